// =============================================================================
// fv_nwl_steps.sv : Dispatch and step chain under test, by position
// =============================================================================

module fv_nwl_steps
  import nwl_pkg::*;
#(
    parameter int CHAIN_STEPS = STEP_COUNT
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic            [           1:0]                 i_win_valid,
    input nwl_win_t        [           1:0]                 i_win,
    input nwl_port_entry_t [BANK_COUNT-1:0][PORT_COUNT-1:0] i_port_table,
    input nwl_tbl_req_t                                     i_tbl_req,

    output logic     [ENGINE_COUNT-1:0][STEP_CYCLES*CHAIN_STEPS:0] o_pos_valid,
    output nwl_ctx_t [ENGINE_COUNT-1:0][STEP_CYCLES*CHAIN_STEPS:0] o_pos_ctx
);

  localparam int LAST_CYCLE = STEP_CYCLES - 1;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic         [  CHAIN_STEPS:0][ ENGINE_COUNT-1:0] ctx_valid;
  nwl_ctx_t     [  CHAIN_STEPS:0][ ENGINE_COUNT-1:0] ctx;
  logic         [CHAIN_STEPS-1:0][TBL_DATA_BITS-1:0] stage_rdata;
  nwl_ecc_evt_t [CHAIN_STEPS-1:0]                    stage_tbl_ecc;
  nwl_ecc_evt_t [CHAIN_STEPS-1:0][ ENGINE_COUNT-1:0] stage_ecc_evt;

  nwl_disp u_disp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_win_valid (i_win_valid),
      .i_win       (i_win),
      .i_port_table(i_port_table),
      .o_ctx_valid (ctx_valid[0]),
      .o_ctx       (ctx[0])
  );

  // The last step of the chain keeps the strap of the last step of the block
  for (genvar step = 0; step < CHAIN_STEPS; step++) begin : g_stage
    localparam logic [STEP_BITS-1:0] STRAP =
        (step == CHAIN_STEPS - 1) ? STEP_BITS'(STEP_COUNT - 1) : STEP_BITS'(step);

    nwl_stage u_stage (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_step     (STRAP),
        .i_ctx_valid(ctx_valid[step]),
        .i_ctx      (ctx[step]),
        .o_ctx_valid(ctx_valid[step+1]),
        .o_ctx      (ctx[step+1]),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(stage_rdata[step]),
        .o_tbl_ecc  (stage_tbl_ecc[step]),
        .o_ecc_evt  (stage_ecc_evt[step])
    );
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rdata;
  assign unused_rdata = ^{stage_rdata, stage_tbl_ecc, stage_ecc_evt};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Context positions
  // ===========================================================================
  // Position 0 is the dispatch register, position 8k + c is cycle c of step k
  // and position 8k + 8 the output register of step k.
  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_pos_engine
    for (genvar step = 0; step <= CHAIN_STEPS; step++) begin : g_pos_reg
      assign o_pos_valid[engine][STEP_CYCLES*step] = ctx_valid[step][engine];
      assign o_pos_ctx[engine][STEP_CYCLES*step]   = ctx[step][engine];
    end
    for (genvar step = 0; step < CHAIN_STEPS; step++) begin : g_pos_step
      for (genvar cycle = 1; cycle <= LAST_CYCLE; cycle++) begin : g_pos_cycle
        assign o_pos_valid[engine][STEP_CYCLES*step+cycle] =
            g_stage[step].u_stage.g_engine[engine].u_step.valid_r[cycle];
        assign o_pos_ctx[engine][STEP_CYCLES*step+cycle] =
            g_stage[step].u_stage.g_engine[engine].u_step.ctx_r[cycle];
      end
    end
  end

endmodule
