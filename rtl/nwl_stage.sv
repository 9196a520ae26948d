// =============================================================================
// nwl_stage.sv : One header step of both engines
// =============================================================================

module nwl_stage
  import nwl_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [STEP_BITS-1:0] i_step,

    input  logic     [ENGINE_COUNT-1:0] i_ctx_valid,
    input  nwl_ctx_t [ENGINE_COUNT-1:0] i_ctx,
    output logic     [ENGINE_COUNT-1:0] o_ctx_valid,
    output nwl_ctx_t [ENGINE_COUNT-1:0] o_ctx,

    input  nwl_tbl_req_t                     i_tbl_req,
    output logic         [TBL_DATA_BITS-1:0] o_tbl_rdata,
    output nwl_ecc_evt_t                     o_tbl_ecc,

    output nwl_ecc_evt_t [ENGINE_COUNT-1:0] o_ecc_evt
);

  // ===========================================================================
  // Table request register
  // ===========================================================================
  // The request fans out from nwl_cfg to all twelve stages and into the
  // microcode macros, so a request for this step is registered first. This
  // is the extra cycle of TBL_RD_LATENCY over TBL_RAM_LATENCY. The step
  // number is a strap tied off by nwl_top, so the twelve stages share one
  // module and one netlist.
  logic         req_valid_r;
  nwl_tbl_req_t req_hold_r;
  nwl_tbl_req_t tbl_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= i_tbl_req.valid && (i_tbl_req.step == i_step);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tbl_req.valid && (i_tbl_req.step == i_step)) begin
      req_hold_r <= i_tbl_req;
    end
  end

  always_comb begin
    tbl_req       = req_hold_r;
    tbl_req.valid = req_valid_r;
  end

  // ===========================================================================
  // Table request decode
  // ===========================================================================
  logic                              step_hit;
  logic                              uc_cfg_en;
  logic                              tc_cfg_en;
  logic          [TBL_DATA_BITS-1:0] uc_cfg_rdata;
  logic          [TBL_DATA_BITS-1:0] tc_cfg_rdata;
  nwl_tc_entry_t                     tc_cfg_entry;

  assign step_hit = tbl_req.valid && (tbl_req.step == i_step);
  assign uc_cfg_en = step_hit && (tbl_req.table_id == TBL_UCODE);
  assign tc_cfg_en = step_hit && (tbl_req.table_id == TBL_TCAM);

  assign tc_cfg_entry = nwl_tc_entry_t'(tbl_req.wdata[$bits(nwl_tc_entry_t)-1:0]);

  // Only one unit answers a given request
  assign o_tbl_rdata = uc_cfg_rdata | tc_cfg_rdata;

  // ===========================================================================
  // Tables
  // ===========================================================================
  logic [ENGINE_COUNT-1:0]                    uc_rd_en;
  logic [ENGINE_COUNT-1:0]                    uc_rd_bank;
  logic [ENGINE_COUNT-1:0][UC_INDEX_BITS-1:0] uc_rd_index;
  logic [ENGINE_COUNT-1:0][      UC_BITS-1:0] uc_rd_word;
  logic [ENGINE_COUNT-1:0]                    uc_rd_ecc_uncorrectable;

  logic [ENGINE_COUNT-1:0][  TC_KEY_BITS-1:0] tc_key;
  logic [ENGINE_COUNT-1:0]                    tc_bank;
  logic [ENGINE_COUNT-1:0]                    tc_hit;
  logic [ENGINE_COUNT-1:0][              1:0] tc_action;
  logic [ENGINE_COUNT-1:0][UC_INDEX_BITS-1:0] tc_next_index;

  nwl_ucode u_ucode (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg_en              (uc_cfg_en),
      .i_cfg_write           (tbl_req.write),
      .i_cfg_bank            (tbl_req.bank),
      .i_cfg_index           (tbl_req.index[UC_INDEX_BITS-1:0]),
      .i_cfg_wdata           (tbl_req.wdata),
      .o_cfg_rdata           (uc_cfg_rdata),
      .o_cfg_ecc             (o_tbl_ecc),
      .i_rd_en               (uc_rd_en),
      .i_rd_bank             (uc_rd_bank),
      .i_rd_index            (uc_rd_index),
      .o_rd_word             (uc_rd_word),
      .o_rd_ecc_uncorrectable(uc_rd_ecc_uncorrectable),
      .o_ecc_evt             (o_ecc_evt)
  );

  nwl_tcam u_tcam (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg_en    (tc_cfg_en),
      .i_cfg_write (tbl_req.write),
      .i_cfg_bank  (tbl_req.bank),
      .i_cfg_index (tbl_req.index),
      .i_cfg_entry (tc_cfg_entry),
      .o_cfg_rdata (tc_cfg_rdata),
      .i_key       (tc_key),
      .i_bank      (tc_bank),
      .o_hit       (tc_hit),
      .o_action    (tc_action),
      .o_next_index(tc_next_index)
  );

  // ===========================================================================
  // Engines
  // ===========================================================================
  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_engine
    nwl_step u_step (
        .i_clk                 (i_clk),
        .i_rst_n               (i_rst_n),
        .i_step                (i_step),
        .i_ctx_valid           (i_ctx_valid[engine]),
        .i_ctx                 (i_ctx[engine]),
        .o_ctx_valid           (o_ctx_valid[engine]),
        .o_ctx                 (o_ctx[engine]),
        .o_uc_rd_en            (uc_rd_en[engine]),
        .o_uc_bank             (uc_rd_bank[engine]),
        .o_uc_index            (uc_rd_index[engine]),
        .i_uc_word             (uc_rd_word[engine]),
        .i_uc_ecc_uncorrectable(uc_rd_ecc_uncorrectable[engine]),
        .o_tc_key              (tc_key[engine]),
        .o_tc_bank             (tc_bank[engine]),
        .i_tc_hit              (tc_hit[engine]),
        .i_tc_action           (tc_action[engine]),
        .i_tc_next_index       (tc_next_index[engine])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [TBL_RAM_LATENCY:1] rd_this_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_this_step_r <= '0;
    end else begin
      rd_this_step_r <= {
        rd_this_step_r[TBL_RAM_LATENCY-1:1], (uc_cfg_en || tc_cfg_en) && !tbl_req.write
      };
    end
  end

  // Strap
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_step) < STEP_COUNT);

  a_step_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_step));

  a_uc_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    uc_cfg_en |-> (int'(tbl_req.index) < UC_DEPTH));

  a_rdata_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rd_this_step_r[TBL_RAM_LATENCY] |-> (o_tbl_rdata == '0));

  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (uc_cfg_rdata == '0) || (tc_cfg_rdata == '0));

  a_ecc_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rd_this_step_r[TBL_RAM_LATENCY] |-> (o_tbl_ecc == '0));
`endif

endmodule
