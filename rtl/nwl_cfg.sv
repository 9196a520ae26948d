// =============================================================================
// nwl_cfg.sv : APB registers, table access and control
// =============================================================================

module nwl_cfg
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    output logic o_irq,
    input  logic i_commit,
    output logic o_commit_done,

    output logic            [   EPOCH_BITS-1:0]                 o_epoch,
    output logic                                                o_prog_ok,
    output nwl_port_entry_t [   BANK_COUNT-1:0][PORT_COUNT-1:0] o_port_table,
    output nwl_tbl_req_t                                        o_tbl_req,
    input  logic            [TBL_DATA_BITS-1:0]                 i_tbl_rdata,

    input logic        [  BANK_COUNT-1:0][2:0] i_inflight_inc,
    input logic        [  BANK_COUNT-1:0][2:0] i_inflight_dec,
    input logic        [ENGINE_COUNT-1:0]      i_exit_valid,
    input logic        [ENGINE_COUNT-1:0]      i_exit_bank,
    input nwl_rx_evt_t                         i_rx_evt,
    input logic        [             1:0]      i_res_drop,
    input logic        [    SEQ_BITS-1:0]      i_next_seq,

    input logic         [           1:0]                            i_res_valid,
    input logic                                                     i_res_ready,
    input logic         [           1:0][$bits(nwl_exc_kind_e)-1:0] i_res_kind,
    input nwl_ecc_evt_t [STEP_COUNT-1:0][         ENGINE_COUNT-1:0] i_ecc_evt,
    input nwl_ecc_evt_t                                             i_tbl_ecc
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam int REG_BITS = 32;
  localparam int STRB_BITS = REG_BITS / 8;
  localparam int ADDR_BITS = 12;
  localparam int WORD_ADDR_BITS = ADDR_BITS - 2;

  localparam logic [WORD_ADDR_BITS-1:0] WORD_ID = 10'h000;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_VERSION = 10'h001;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_CTRL = 10'h002;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_STATUS = 10'h003;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_IRQ_STATUS = 10'h004;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_IRQ_ENABLE = 10'h005;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_EPOCH = 10'h006;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_INFLIGHT = 10'h007;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_COMMIT_STATUS = 10'h008;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_COMMIT_SEQ = 10'h009;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_BANK_STATUS = 10'h00A;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_COMMIT_CRC = 10'h00B;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_COMMIT_CTRL = 10'h00C;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_CHECK_CTRL = 10'h00D;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_CHECK_STATUS = 10'h00E;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_CHECK_CRC = 10'h00F;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_DATA0 = 10'h010;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_CMD = 10'h01C;
  localparam logic [WORD_ADDR_BITS-1:0] WORD_ECC_LOG = 10'h02C;

  localparam logic [REG_BITS-1:0] ID_VALUE = 32'h4E57_4C50;
  localparam logic [REG_BITS-1:0] VERSION_VALUE = 32'h0003_0000;

  // IRQ_STATUS bits
  localparam int IRQ_BITS = 11;
  localparam int IRQ_TBL_ERR = 0;
  localparam int IRQ_ADDR_ERR = 1;
  localparam int IRQ_WIN_DROP = 2;
  localparam int IRQ_RES_DROP = 3;
  localparam int IRQ_RX_BREAK = 4;
  localparam int IRQ_ORPHAN = 5;
  localparam int IRQ_COMMIT_REFUSED = 6;
  localparam int IRQ_DRAIN_DONE = 7;
  localparam int IRQ_CHECK_DONE = 8;
  localparam int IRQ_ECC_CORR = 9;
  localparam int IRQ_ECC_UNCORR = 10;

  // COMMIT_CTRL and CHECK_CTRL fields
  localparam int ACTION_BITS = 2;
  localparam int STROBE_BIT = 8;
  localparam int START_BIT = 0;

  // Table entries and the DATA words a read covers
  localparam int TC_ENTRY_BITS = $bits(nwl_tc_entry_t);
  localparam int PORT_ENTRY_BITS = $bits(nwl_port_entry_t);
  localparam int TC_WORDS = (TC_ENTRY_BITS + REG_BITS - 1) / REG_BITS;
  localparam int PORT_WORDS = (PORT_ENTRY_BITS + REG_BITS - 1) / REG_BITS;

  localparam logic [TBL_DATA_BITS-1:0] TC_KEEP = {
    {(TBL_DATA_BITS - TC_ENTRY_BITS) {1'b0}}, {TC_ENTRY_BITS{1'b1}}
  };
  localparam logic [TBL_DATA_BITS-1:0] TC_COVER = {
    {(TBL_DATA_BITS - TC_WORDS * REG_BITS) {1'b0}}, {(TC_WORDS * REG_BITS) {1'b1}}
  };
  localparam logic [TBL_DATA_BITS-1:0] PORT_COVER = {
    {(TBL_DATA_BITS - PORT_WORDS * REG_BITS) {1'b0}}, {(PORT_WORDS * REG_BITS) {1'b1}}
  };

  // CMD wait limit in cycles
  localparam int MAX_WAIT = 4;

  typedef struct packed {
    logic [TC_INDEX_BITS-1:0] index;
    logic [STEP_BITS-1:0]     step;
    logic                     write;
    logic                     bank;
    logic [1:0]               table_id;
  } cmd_t;

  localparam int CMD_BITS = $bits(cmd_t);

  // ===========================================================================
  // Declarations
  // ===========================================================================
  logic                                                       parse_en_r;
  logic                                                       parse_en_nxt;
  logic               [      IRQ_BITS-1:0]                    irq_status_r;
  logic               [      IRQ_BITS-1:0]                    irq_status_nxt;
  logic               [      IRQ_BITS-1:0]                    irq_enable_r;
  logic               [      IRQ_BITS-1:0]                    irq_enable_nxt;
  logic               [      IRQ_BITS-1:0]                    irq_set;
  logic               [      IRQ_BITS-1:0]                    irq_clear;
  logic               [TBL_DATA_WORDS-1:0][     REG_BITS-1:0] data_r;
  logic               [TBL_DATA_WORDS-1:0][     REG_BITS-1:0] data_nxt;
  cmd_t                                                       cmd_r;
  cmd_t                                                       cmd_new;
  nwl_port_entry_t    [    BANK_COUNT-1:0][   PORT_COUNT-1:0] port_table_r;

  logic               [WORD_ADDR_BITS-1:0]                    word_addr;
  logic               [      REG_BITS-1:0]                    strb_mask;
  logic               [      REG_BITS-1:0]                    read_data;
  logic                                                       addr_mapped;
  logic                                                       data_hit;
  logic               [               3:0]                    data_index;
  logic                                                       cnt_hit;
  logic               [      REG_BITS-1:0]                    cnt_rdata;
  logic                                                       setup;
  logic                                                       access_r;
  logic                                                       write_r;
  logic                                                       mapped_r;
  logic               [WORD_ADDR_BITS-1:0]                    word_addr_r;
  logic                                                       data_hit_r;
  logic               [               3:0]                    data_index_r;
  logic               [      REG_BITS-1:0]                    wdata_r;
  logic               [      REG_BITS-1:0]                    strb_mask_r;
  logic                                                       reg_write;
  logic                                                       addr_error;
  logic                                                       pready_r;
  logic                                                       pready_nxt;
  logic                                                       pslverr_r;
  logic               [      REG_BITS-1:0]                    prdata_r;
  logic                                                       irq_r;

  logic                                                       cmd_access;
  logic                                                       cmd_legal;
  logic                                                       cmd_free;
  logic                                                       cmd_accept;
  logic                                                       cmd_reject;
  logic                                                       cmd_reject_r;
  logic                                                       cmd_go_r;
  logic                                                       cmd_start;
  logic                                                       cmd_done_nxt;
  logic                                                       busy_r;
  logic                                                       busy_nxt;
  logic                                                       issue_r;
  logic                                                       tbl_valid_r;
  logic                                                       tbl_valid_nxt;
  logic                                                       cmd_stage;
  logic               [TBL_RD_LATENCY-1:0]                    read_pipe_r;
  logic               [TBL_RD_LATENCY-1:0]                    read_pipe_nxt;
  logic                                                       capture;
  logic                                                       read_done_r;
  logic                                                       cmd_ecc_error;
  logic                                                       local_done;
  logic                                                       cmd_done;
  logic                                                       port_write;
  logic                                                       port_read;
  nwl_port_entry_t                                            port_entry;
  nwl_tbl_req_t                                               cmd_req;

  // Commit and check
  logic                                                       local_strobe_r;
  logic                                                       local_strobe_nxt;
  logic                                                       arm_write;
  logic                                                       crc_write;
  logic                                                       access_busy;
  logic                                                       strobe_accept;
  logic                                                       strobe_refuse;
  logic               [    EPOCH_BITS-1:0]                    epoch;
  nwl_bank_status_t                                           bank_status;
  logic                                                       active_committed;
  logic                                                       commit_done;
  logic                                                       drain_done;
  logic               [   ACTION_BITS-1:0]                    action;
  logic               [      CRC_BITS-1:0]                    commit_crc;
  nwl_commit_status_t                                         commit_status;
  logic               [      SEQ_BITS-1:0]                    commit_seq;
  logic               [    BANK_COUNT-1:0][INFLIGHT_BITS-1:0] inflight;

  logic                                                       check_access;
  logic                                                       check_accept;
  logic                                                       check_reject;
  logic                                                       check_reject_r;
  logic                                                       check_go_r;
  logic                                                       check_start;
  logic                                                       check_busy;
  logic                                                       check_finish;
  nwl_check_res_t                                             check_finish_result;
  logic                                                       check_done;
  nwl_check_res_t                                             check_result;
  nwl_tbl_req_t                                               check_req;

  // Counters and error log
  logic                                                       accept_commit;
  logic                                                       accept_revert;
  logic               [TBL_RD_LATENCY-1:0]                    ucode_read_r;
  logic               [TBL_RD_LATENCY-1:0][    STEP_BITS-1:0] ucode_step_r;
  logic                                                       log_clear;
  logic                                                       ecc_corr;
  logic                                                       ecc_uncorr;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  assign word_addr = i_paddr[ADDR_BITS-1:2];
  assign data_hit      = (word_addr >= WORD_DATA0)
                      && (word_addr < WORD_DATA0 + WORD_ADDR_BITS'(TBL_DATA_WORDS));
  assign data_index = 4'(word_addr - WORD_DATA0);

  always_comb begin
    for (int lane = 0; lane < STRB_BITS; lane++) begin
      strb_mask[lane*8+:8] = {8{i_pstrb[lane]}};
    end
  end

  // ===========================================================================
  // Read mux
  // ===========================================================================
  always_comb begin
    read_data   = '0;
    addr_mapped = 1'b1;
    if (data_hit) begin
      read_data = data_r[data_index];
    end else if (cnt_hit) begin
      read_data = cnt_rdata;
    end else begin
      case (word_addr)
        WORD_ID:            read_data = ID_VALUE;
        WORD_VERSION:       read_data = VERSION_VALUE;
        WORD_CTRL:          read_data[0] = parse_en_r;
        WORD_STATUS:        read_data[3:0] = {check_busy, busy_r, commit_done, parse_en_r};
        WORD_IRQ_STATUS:    read_data[IRQ_BITS-1:0] = irq_status_r;
        WORD_IRQ_ENABLE:    read_data[IRQ_BITS-1:0] = irq_enable_r;
        WORD_EPOCH:         read_data[EPOCH_BITS:0] = {epoch[0], epoch};
        WORD_INFLIGHT: begin
          read_data[INFLIGHT_BITS-1:0] = inflight[0];
          read_data[16+:INFLIGHT_BITS] = inflight[1];
        end
        WORD_COMMIT_STATUS: read_data[$bits(nwl_commit_status_t)-1:0] = commit_status;
        WORD_COMMIT_SEQ:    read_data = commit_seq;
        WORD_BANK_STATUS:   read_data[$bits(nwl_bank_status_t)-1:0] = bank_status;
        WORD_COMMIT_CRC:    read_data = commit_crc;
        WORD_COMMIT_CTRL:   read_data[ACTION_BITS-1:0] = action;
        WORD_CHECK_CTRL:    read_data = '0;
        WORD_CHECK_STATUS: begin
          read_data[0]     = check_busy;
          read_data[1]     = check_done;
          read_data[2]     = check_result.pass;
          read_data[3]     = check_result.bank;
          read_data[7:4]   = check_result.rule;
          read_data[11:8]  = check_result.step;
          read_data[16:12] = check_result.index;
        end
        WORD_CHECK_CRC:     read_data = check_result.crc;
        WORD_CMD:           read_data[CMD_BITS-1:0] = cmd_r;
        default:            addr_mapped = 1'b0;
      endcase
    end
  end

  // ===========================================================================
  // Access control
  // ===========================================================================
  // The address is decoded and the response registered in the setup phase, so
  // PREADY, PRDATA and PSLVERR come from flops and a register access still has
  // no wait state. Writes take effect at the end of the first access cycle.
  assign setup      = i_psel && !i_penable;
  assign reg_write  = access_r && write_r && mapped_r;
  assign addr_error = access_r && !mapped_r;

  always_comb begin
    if (setup) begin
      pready_nxt = !cmd_accept;
    end else begin
      pready_nxt = !busy_nxt || cmd_done_nxt;
    end
  end

  // A setup phase in reset, the last reset cycle included, is answered with
  // PSLVERR and no wait state, and access_r stays low, so the transfer has no
  // effect even when its access phase falls after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r  <= 1'b0;
      pready_r  <= setup;
      pslverr_r <= setup;
    end else begin
      access_r  <= setup;
      pready_r  <= pready_nxt;
      pslverr_r <= (setup && (!addr_mapped || cmd_reject || check_reject)) || cmd_ecc_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) begin
      write_r      <= i_pwrite;
      mapped_r     <= addr_mapped;
      word_addr_r  <= word_addr;
      data_hit_r   <= data_hit;
      data_index_r <= data_index;
      wdata_r      <= i_pwdata;
      strb_mask_r  <= strb_mask;
      prdata_r     <= read_data;
    end
  end

  assign o_prdata = prdata_r;
  assign o_pready = pready_r;
  assign o_pslverr = pslverr_r;

  // ===========================================================================
  // Table command check
  // ===========================================================================
  // Decided in the setup phase on the bank state after a strobe of the same
  // cycle. An accepted strobe leaves both banks in use, so it rejects the
  // command outright and the strobe only gates the verdict at the end.
  assign cmd_access = setup && i_pwrite && (word_addr == WORD_CMD);
  assign cmd_new    = cmd_t'(((CMD_BITS'(cmd_r) & ~strb_mask[CMD_BITS-1:0])
                    | (i_pwdata[CMD_BITS-1:0] & strb_mask[CMD_BITS-1:0])));

  always_comb begin
    case (cmd_new.table_id)
      TBL_UCODE: cmd_legal = (int'(cmd_new.step) < STEP_COUNT) && (int'(cmd_new.index) < UC_DEPTH);
      TBL_TCAM: cmd_legal = (int'(cmd_new.step) < STEP_COUNT) && (int'(cmd_new.index) < TC_ENTRIES);
      TBL_PORT: cmd_legal = int'(cmd_new.index) < PORT_COUNT;
      default: cmd_legal = 1'b0;
    endcase
  end

  assign cmd_free   = (cmd_new.bank != bank_status.active) && !bank_status.in_use[cmd_new.bank]
                    && !check_busy;
  assign cmd_accept = i_rst_n && cmd_access && cmd_legal && cmd_free && !strobe_accept;
  assign cmd_reject = cmd_access && !cmd_accept;

  // ===========================================================================
  // Table access sequence
  // ===========================================================================
  // An accepted command is held in cmd_r from the end of its setup phase.
  // A step table read leaves in the first access cycle, and its data is
  // registered one cycle before the end, so PSLVERR for an uncorrectable
  // word comes from a flop within four wait states. Writes and port table
  // accesses start at the end of the first access cycle, so a reset in that
  // cycle still stops them. PREADY is registered, so the end of the command
  // is predicted one cycle ahead.
  assign cmd_start = access_r && cmd_go_r;
  assign cmd_stage = (cmd_r.table_id != TBL_PORT);
  assign local_done = issue_r;
  assign capture = read_pipe_r[TBL_RD_LATENCY-1];
  assign cmd_done = local_done || read_done_r;
  assign busy_nxt = cmd_start || (busy_r && !cmd_done);
  assign cmd_ecc_error = capture && (cmd_r.table_id == TBL_UCODE) && i_tbl_ecc.uncorrectable;

  assign tbl_valid_nxt = (cmd_accept && !cmd_new.write && (cmd_new.table_id != TBL_PORT))
                       || (cmd_start && cmd_r.write && cmd_stage);

  always_comb begin
    read_pipe_nxt[0] = tbl_valid_r && !cmd_r.write;
    for (int stage = 1; stage < TBL_RD_LATENCY; stage++) begin
      read_pipe_nxt[stage] = read_pipe_r[stage-1];
    end
    cmd_done_nxt = (cmd_start && (cmd_r.write || !cmd_stage)) || capture;
  end

  assign cmd_req.valid    = tbl_valid_r;
  assign cmd_req.write    = cmd_r.write;
  assign cmd_req.table_id = cmd_r.table_id;
  assign cmd_req.bank     = cmd_r.bank;
  assign cmd_req.step     = cmd_r.step;
  assign cmd_req.index    = cmd_r.index;
  assign cmd_req.wdata    = data_r;

  // Not gated by reset, to keep i_rst_n off the output. A request left valid
  // in a reset cycle is dropped by the reset request register of each stage.
  // The check and a command never overlap, since CMD writes are rejected
  // while the check runs.
  assign o_tbl_req        = check_req.valid ? check_req : cmd_req;

  // ===========================================================================
  // Port start table
  // ===========================================================================
  // Gated by reset because the entries themselves are not reset.
  assign port_write       = i_rst_n && issue_r && cmd_r.write && (cmd_r.table_id == TBL_PORT);
  assign port_read        = issue_r && !cmd_r.write && (cmd_r.table_id == TBL_PORT);
  assign port_entry       = port_table_r[cmd_r.bank][cmd_r.index[PORT_BITS-1:0]];
  assign o_port_table     = port_table_r;

  always_ff @(posedge i_clk) begin
    if (port_write) begin
      port_table_r[cmd_r.bank][cmd_r.index[PORT_BITS-1:0]] <= data_r[0][PORT_ENTRY_BITS-1:0];
    end
  end

  // ===========================================================================
  // Staging data
  // ===========================================================================
  always_comb begin
    data_nxt = data_r;
    if (reg_write && data_hit_r) begin
      data_nxt[data_index_r] = (data_r[data_index_r] & ~strb_mask_r) | (wdata_r & strb_mask_r);
    end
    if (capture) begin
      if (cmd_r.table_id == TBL_UCODE) begin
        data_nxt = i_tbl_rdata;
      end else begin
        data_nxt = (data_r & ~TC_COVER) | (i_tbl_rdata & TC_KEEP);
      end
    end
    if (port_read) begin
      data_nxt = (data_r & ~PORT_COVER) | TBL_DATA_BITS'(port_entry);
    end
  end

  // ===========================================================================
  // Commit control
  // ===========================================================================
  // The local strobe is the first access cycle of a COMMIT_CTRL write with
  // STROBE set. It is flagged in the setup phase, so that it is one flop deep.
  assign local_strobe_nxt = setup && i_pwrite && (word_addr == WORD_COMMIT_CTRL)
                          && i_pstrb[STROBE_BIT/8] && i_pwdata[STROBE_BIT];
  assign arm_write   = reg_write && (word_addr_r == WORD_COMMIT_CTRL) && strb_mask_r[0]
                     && !(strb_mask_r[STROBE_BIT] && wdata_r[STROBE_BIT]);
  assign crc_write = reg_write && (word_addr_r == WORD_COMMIT_CRC);
  assign access_busy = cmd_start || busy_r || check_start || check_busy;

  nwl_commit u_commit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_commit          (i_commit),
      .i_local_strobe    (local_strobe_r),
      .i_arm_write       (arm_write),
      .i_arm_action      (wdata_r[ACTION_BITS-1:0]),
      .i_crc_write       (crc_write),
      .i_crc_wdata       (wdata_r),
      .i_crc_mask        (strb_mask_r),
      .i_access_busy     (access_busy),
      .o_accept          (strobe_accept),
      .o_refuse          (strobe_refuse),
      .o_accept_commit   (accept_commit),
      .o_accept_revert   (accept_revert),
      .i_bank_write      (cmd_accept && cmd_new.write),
      .i_bank_write_sel  (cmd_new.bank),
      .i_check_finish    (check_finish),
      .i_check_result    (check_finish_result),
      .i_inflight_inc    (i_inflight_inc),
      .i_inflight_dec    (i_inflight_dec),
      .i_exit_valid      (i_exit_valid),
      .i_exit_bank       (i_exit_bank),
      .i_next_seq        (i_next_seq),
      .o_epoch           (epoch),
      .o_bank_status     (bank_status),
      .o_active_committed(active_committed),
      .o_commit_done     (commit_done),
      .o_drain_done      (drain_done),
      .o_action          (action),
      .o_commit_crc      (commit_crc),
      .o_status          (commit_status),
      .o_commit_seq      (commit_seq),
      .o_inflight        (inflight)
  );

  // ===========================================================================
  // Check
  // ===========================================================================
  // A start is decided like a CMD write, in its setup phase after the strobe,
  // and it starts in its first access cycle on the shadow bank.
  assign check_access = setup && i_pwrite && (word_addr == WORD_CHECK_CTRL) && i_pstrb[0]
                      && i_pwdata[START_BIT];
  assign check_accept = i_rst_n && check_access && !bank_status.in_use[!bank_status.active]
                      && !check_busy && !strobe_accept;
  assign check_reject = check_access && !check_accept;
  assign check_start = access_r && check_go_r;

  nwl_check u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (check_start),
      .i_bank         (!bank_status.active),
      .i_port_table   (port_table_r),
      .i_bank_in_use  (bank_status.in_use),
      .o_tbl_req      (check_req),
      .i_tbl_rdata    (i_tbl_rdata),
      .i_tbl_ecc      (i_tbl_ecc),
      .o_busy         (check_busy),
      .o_finish       (check_finish),
      .o_finish_result(check_finish_result),
      .o_done         (check_done),
      .o_result       (check_result)
  );

  // ===========================================================================
  // Control and interrupts
  // ===========================================================================
  always_comb begin
    parse_en_nxt = parse_en_r;
    if (reg_write && (word_addr_r == WORD_CTRL) && strb_mask_r[0]) begin
      parse_en_nxt = wdata_r[0];
    end
  end

  always_comb begin
    irq_enable_nxt = irq_enable_r;
    if (reg_write && (word_addr_r == WORD_IRQ_ENABLE)) begin
      irq_enable_nxt = (irq_enable_r & ~strb_mask_r[IRQ_BITS-1:0])
                     | (wdata_r[IRQ_BITS-1:0] & strb_mask_r[IRQ_BITS-1:0]);
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_TBL_ERR] = cmd_reject_r || check_reject_r;
    irq_set[IRQ_ADDR_ERR] = addr_error;
    irq_set[IRQ_WIN_DROP] = |i_rx_evt.fifo_drop;
    irq_set[IRQ_RES_DROP] = |i_res_drop;
    irq_set[IRQ_RX_BREAK] = |{i_rx_evt.start_drop, i_rx_evt.open_start, i_rx_evt.wait_timeout};
    irq_set[IRQ_ORPHAN] = |i_rx_evt.orphan;
    irq_set[IRQ_COMMIT_REFUSED] = strobe_refuse;
    irq_set[IRQ_DRAIN_DONE] = drain_done;
    irq_set[IRQ_CHECK_DONE] = check_finish;
    irq_set[IRQ_ECC_CORR] = ecc_corr;
    irq_set[IRQ_ECC_UNCORR] = ecc_uncorr;
  end

  // A clearing write loses to an event in the same cycle
  assign irq_clear      = (reg_write && (word_addr_r == WORD_IRQ_STATUS))
                        ? (wdata_r[IRQ_BITS-1:0] & strb_mask_r[IRQ_BITS-1:0]) : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

  assign o_irq = irq_r;
  assign o_commit_done = commit_done;
  assign o_epoch = epoch;

  // Both terms are flops, and nwl_rx registers the product with the beat
  assign o_prog_ok = parse_en_r && active_committed;

  // ===========================================================================
  // Event counters and error log
  // ===========================================================================
  // Microcode reads of the table port, CMD and check alike, are followed
  // to their answer for the step of a logged error. The pipe is reset, so a
  // read cut by reset is neither logged nor flagged.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ucode_read_r <= '0;
    end else begin
      ucode_read_r <= {
        ucode_read_r[TBL_RD_LATENCY-2:0],
        o_tbl_req.valid && !o_tbl_req.write && (o_tbl_req.table_id == TBL_UCODE)
      };
    end
  end

  always_ff @(posedge i_clk) begin
    ucode_step_r <= {ucode_step_r[TBL_RD_LATENCY-2:0], o_tbl_req.step};
  end

  assign log_clear = reg_write && (word_addr_r == WORD_ECC_LOG) && strb_mask_r[0] && wdata_r[0];

  nwl_cnt u_cnt (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rx_evt       (i_rx_evt),
      .i_res_drop     (i_res_drop),
      .i_res_valid    (i_res_valid),
      .i_res_ready    (i_res_ready),
      .i_res_kind     (i_res_kind),
      .i_accept_commit(accept_commit),
      .i_accept_revert(accept_revert),
      .i_refuse       (strobe_refuse),
      .i_ecc_evt      (i_ecc_evt),
      .i_tbl_ecc      (i_tbl_ecc),
      .i_tbl_ecc_valid(ucode_read_r[TBL_RD_LATENCY-1]),
      .i_tbl_step     (ucode_step_r[TBL_RD_LATENCY-1]),
      .i_log_clear    (log_clear),
      .o_ecc_corr     (ecc_corr),
      .o_ecc_uncorr   (ecc_uncorr),
      .i_rd_word      (word_addr),
      .o_rd_hit       (cnt_hit),
      .o_rd_data      (cnt_rdata)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parse_en_r     <= 1'b0;
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      data_r         <= '0;
      cmd_r          <= '0;
      busy_r         <= 1'b0;
      issue_r        <= 1'b0;
      tbl_valid_r    <= 1'b0;
      read_pipe_r    <= '0;
      read_done_r    <= 1'b0;
      cmd_reject_r   <= cmd_reject;
      cmd_go_r       <= 1'b0;
      check_reject_r <= check_reject;
      check_go_r     <= 1'b0;
      local_strobe_r <= 1'b0;
      irq_r          <= 1'b0;
    end else begin
      parse_en_r     <= parse_en_nxt;
      irq_status_r   <= irq_status_nxt;
      irq_enable_r   <= irq_enable_nxt;
      data_r         <= data_nxt;
      busy_r         <= busy_nxt;
      issue_r        <= cmd_start && (cmd_r.write || !cmd_stage);
      tbl_valid_r    <= tbl_valid_nxt;
      cmd_go_r       <= cmd_accept;
      read_pipe_r    <= read_pipe_nxt;
      read_done_r    <= capture;
      cmd_reject_r   <= cmd_reject;
      check_reject_r <= check_reject;
      check_go_r     <= check_accept;
      local_strobe_r <= local_strobe_nxt;
      irq_r          <= |(irq_status_nxt & irq_enable_nxt);
      if (cmd_accept) begin
        cmd_r <= cmd_new;
      end
    end
  end

  // Ignored: PPROT and the byte offset
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_paddr[1:0], i_pprot};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int WAIT_COUNT_BITS = $clog2(MAX_WAIT + 2);

  logic [WAIT_COUNT_BITS-1:0] wait_cycles_r;
  logic                       strobe;

  assign strobe = strobe_accept || strobe_refuse;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_cycles_r <= '0;
    end else begin
      wait_cycles_r <= (i_psel && i_penable && !o_pready) ? wait_cycles_r + 1'b1 : '0;
    end
  end

  // APB protocol
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_r |-> (i_psel && i_penable));

  a_wait_only_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && i_penable && !o_pready) |-> (i_pwrite && (word_addr == WORD_CMD)));

  a_ready_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_pready && !(i_psel && i_penable)) |-> $past(
      !i_rst_n
  ));

  a_wait_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && i_penable && !o_pready) |=>
      (i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  )));

  a_wait_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_cycles_r <= WAIT_COUNT_BITS'(MAX_WAIT));

  a_error_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pslverr |-> (o_pready && i_psel && i_penable));

  // Table requests
  a_read_per_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cmd_start && cmd_stage && !cmd_r.write) |-> cmd_req.valid);

  a_write_per_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cmd_start && cmd_stage && cmd_r.write) |=> cmd_req.valid);

  a_req_from_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_req.valid |-> (cmd_start || $past(
      cmd_start
  )));

  a_ecc_error_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_ecc_error |=> (o_pready && o_pslverr));

  a_req_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_req.valid |=> !cmd_req.valid);

  a_req_stage_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_req.valid |-> (cmd_req.table_id != TBL_PORT));

  a_req_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cmd_req.valid && check_req.valid));

  a_req_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tbl_req.valid |-> !bank_status.in_use[o_tbl_req.bank]);

  a_port_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    port_write |-> !bank_status.in_use[cmd_r.bank]);

  a_check_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_req.valid |-> !check_req.write);

  // Decisions after the strobe
  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_accept |-> (!bank_status.in_use[cmd_new.bank] && !check_busy && !strobe_accept));

  a_check_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_accept |-> (!bank_status.in_use[!bank_status.active] && !check_busy));

  a_strobe_busy_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (strobe && access_busy) |-> !strobe_accept);

  a_check_finish_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_start |-> ##(CHECK_CYCLES - 1) check_finish);

  a_check_busy_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_start |=> check_busy);

  // Corners
  c_strobe_in_cmd_setup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) strobe && cmd_access);

  c_accept_in_cmd_setup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) strobe_accept && cmd_access && cmd_legal);

  c_strobe_in_check_setup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) strobe && check_access);

  c_accept_in_check_setup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) strobe_accept && check_access);

  c_strobe_in_cmd_access :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) strobe && (cmd_start || busy_r));

  c_strobe_in_check_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) strobe && check_start);

  c_check_finish :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) check_finish);

  // Static checks
  if (TBL_RD_LATENCY + 1 > MAX_WAIT) begin : g_latency_check
    $error("Table read latency exceeds the CMD wait limit");
  end
`endif

endmodule
