// =============================================================================
// nwl_tb_regs_pkg.sv : Register map of the testbenches
// =============================================================================

package nwl_tb_regs_pkg;

  // ===========================================================================
  // Register offsets
  // ===========================================================================
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_VERSION = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam bit [11:0] REG_EPOCH = 12'h018;
  localparam bit [11:0] REG_INFLIGHT = 12'h01C;
  localparam bit [11:0] REG_COMMIT_STATUS = 12'h020;
  localparam bit [11:0] REG_COMMIT_SEQ = 12'h024;
  localparam bit [11:0] REG_BANK_STATUS = 12'h028;
  localparam bit [11:0] REG_COMMIT_CRC = 12'h02C;
  localparam bit [11:0] REG_COMMIT_CTRL = 12'h030;
  localparam bit [11:0] REG_CHECK_CTRL = 12'h034;
  localparam bit [11:0] REG_CHECK_STATUS = 12'h038;
  localparam bit [11:0] REG_CHECK_CRC = 12'h03C;
  localparam bit [11:0] REG_DATA0 = 12'h040;
  localparam bit [11:0] REG_CMD = 12'h070;
  localparam bit [11:0] REG_CNT_STARTS = 12'h080;
  localparam bit [11:0] REG_CNT_WIN_DROP = 12'h084;
  localparam bit [11:0] REG_CNT_START_DROP = 12'h088;
  localparam bit [11:0] REG_CNT_RES_DROP = 12'h08C;
  localparam bit [11:0] REG_CNT_RX_BREAK = 12'h090;
  localparam bit [11:0] REG_CNT_ORPHAN = 12'h094;
  localparam bit [11:0] REG_CNT_RESULTS = 12'h098;
  localparam bit [11:0] REG_CNT_ECC_CORR = 12'h09C;
  localparam bit [11:0] REG_CNT_ECC_UNCORR = 12'h0A0;
  localparam bit [11:0] REG_CNT_COMMIT = 12'h0A4;
  localparam bit [11:0] REG_CNT_REVERT = 12'h0A8;
  localparam bit [11:0] REG_CNT_REFUSED = 12'h0AC;
  localparam bit [11:0] REG_ECC_LOG = 12'h0B0;
  localparam bit [11:0] REG_CNT_KIND0 = 12'h0C0;
  localparam int KIND_COUNT = 11;

  // ===========================================================================
  // Identification values
  // ===========================================================================
  localparam bit [31:0] ID_VALUE = 32'h4E57_4C50;
  localparam bit [31:0] VERSION_VALUE = 32'h0003_0000;

  // ===========================================================================
  // Read-only registers
  // ===========================================================================
  // Counters in register order, CNT_STARTS to CNT_REFUSED, then CNT_KIND0 to 10
  localparam int LOW_COUNTERS = 12;
  localparam int COUNTER_COUNT = LOW_COUNTERS + KIND_COUNT;

  // Read-only registers other than the counters
  localparam bit [11:0] REG_READ_ONLY[10] = '{
      REG_ID,
      REG_VERSION,
      REG_STATUS,
      REG_EPOCH,
      REG_INFLIGHT,
      REG_COMMIT_STATUS,
      REG_COMMIT_SEQ,
      REG_BANK_STATUS,
      REG_CHECK_STATUS,
      REG_CHECK_CRC
  };

  function automatic bit [11:0] counter_reg(input int index);
    if (index < LOW_COUNTERS) return REG_CNT_STARTS + 12'(4 * index);
    return REG_CNT_KIND0 + 12'(4 * (index - LOW_COUNTERS));
  endfunction

  // ===========================================================================
  // Unmapped offsets
  // ===========================================================================
  localparam bit [11:0] REG_UNMAPPED[11] = '{
      12'h074,
      12'h078,
      12'h07C,
      12'h0B4,
      12'h0B8,
      12'h0BC,
      12'h0EC,
      12'h0FC,
      12'h100,
      12'h800,
      12'hFFC
  };

endpackage
