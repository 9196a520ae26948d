// =============================================================================
// nwl_ucode.sv : Microcode store of one step
// =============================================================================

module nwl_ucode
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                     i_cfg_en,
    input  logic                     i_cfg_write,
    input  logic                     i_cfg_bank,
    input  logic [UC_INDEX_BITS-1:0] i_cfg_index,
    input  logic [TBL_DATA_BITS-1:0] i_cfg_wdata,
    output logic [TBL_DATA_BITS-1:0] o_cfg_rdata,

    input  logic [ENGINE_COUNT-1:0]                    i_rd_en,
    input  logic [ENGINE_COUNT-1:0]                    i_rd_bank,
    input  logic [ENGINE_COUNT-1:0][UC_INDEX_BITS-1:0] i_rd_index,
    output logic [ENGINE_COUNT-1:0][      UC_BITS-1:0] o_rd_word,
    output logic [ENGINE_COUNT-1:0]                    o_rd_ecc_uncorrectable
);

  // ===========================================================================
  // Port arbitration, configuration first
  // ===========================================================================
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0]                    cfg_use;
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0]                    traffic_use;
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0]                    ram_en;
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0]                    ram_we;
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0][UC_INDEX_BITS-1:0] ram_addr;
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0][      UC_BITS-1:0] ram_rdata;

  // A write updates both engine copies, a read uses the engine 0 copy
  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        cfg_use[bank][engine] = i_cfg_en && (i_cfg_bank == 1'(bank))
            && (i_cfg_write || engine == 0);
        traffic_use[bank][engine] = i_rd_en[engine] && (i_rd_bank[engine] == 1'(bank));
        ram_en[bank][engine] = cfg_use[bank][engine] || traffic_use[bank][engine];
        ram_we[bank][engine] = cfg_use[bank][engine] && i_cfg_write;
        ram_addr[bank][engine] = cfg_use[bank][engine] ? i_cfg_index : i_rd_index[engine];
      end
    end
  end

  // ===========================================================================
  // RAMs, one per bank and engine
  // ===========================================================================
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank
    for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_engine
      nwl_ram_sp #(
          .DEPTH(UC_DEPTH),
          .WIDTH(UC_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en[bank][engine]),
          .i_we   (ram_we[bank][engine]),
          .i_addr (ram_addr[bank][engine]),
          .i_wdata(i_cfg_wdata[UC_BITS-1:0]),
          .o_rdata(ram_rdata[bank][engine])
      );
    end
  end

  // ===========================================================================
  // Traffic read data
  // ===========================================================================
  logic [ENGINE_COUNT-1:0] rd_bank_r1;

  always_ff @(posedge i_clk) begin
    rd_bank_r1 <= i_rd_bank;
  end

  always_comb begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      o_rd_word[engine] = ram_rdata[rd_bank_r1[engine]][engine];
    end
  end

  // Driven by the SECDED decoder once the words carry check bits
  assign o_rd_ecc_uncorrectable = '0;

  // ===========================================================================
  // Configuration read
  // ===========================================================================
  logic               cfg_rd_valid_r1;
  logic               cfg_rd_valid_r2;
  logic               cfg_rd_bank_r1;
  logic [UC_BITS-1:0] cfg_rd_word_r2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_rd_valid_r1 <= 1'b0;
      cfg_rd_valid_r2 <= 1'b0;
    end else begin
      cfg_rd_valid_r1 <= i_cfg_en && !i_cfg_write;
      cfg_rd_valid_r2 <= cfg_rd_valid_r1;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_rd_bank_r1 <= i_cfg_bank;
    if (cfg_rd_valid_r1) begin
      cfg_rd_word_r2 <= ram_rdata[cfg_rd_bank_r1][0];
    end
  end

  assign o_cfg_rdata = cfg_rd_valid_r2 ? TBL_DATA_BITS'(cfg_rd_word_r2) : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Configuration only reaches banks that no packet in flight uses
  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cfg_use & traffic_use) == '0);

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg_en && !i_cfg_write) |-> ##TBL_RAM_LATENCY cfg_rd_valid_r2);
`endif

endmodule
