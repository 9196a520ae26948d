// =============================================================================
// fv_nwl_back.sv : Formal harness for in-flight counts from dispatch to exit
// =============================================================================

module fv_nwl_back
  import nwl_pkg::*;
#(
    parameter int CHAIN_STEPS = STEP_COUNT,
    // Read only by the formal checks
    /* verilator lint_off UNUSEDPARAM */
    parameter bit RESET_ONCE  = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic            [           1:0]                 i_win_valid,
    input nwl_win_t        [           1:0]                 i_win,
    input nwl_port_entry_t [BANK_COUNT-1:0][PORT_COUNT-1:0] i_port_table,
    input nwl_tbl_req_t                                     i_tbl_req
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int LANES = 2;
  localparam int DEPTH = STEP_CYCLES * CHAIN_STEPS;
  localparam int POSITIONS = DEPTH + 1;
  localparam int LAST_CYCLE = STEP_CYCLES - 1;
  localparam int SUM_BITS = INFLIGHT_BITS + 3;
  localparam int STEPS_HELD_MAX = ENGINE_COUNT * (STEP_CYCLES * STEP_COUNT + 1);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic     [CHAIN_STEPS:0][ENGINE_COUNT-1:0]    ctx_valid;
  nwl_ctx_t [CHAIN_STEPS:0][ENGINE_COUNT-1:0]    ctx;
  logic     [CHAIN_STEPS-1:0][TBL_DATA_BITS-1:0] stage_rdata;
  nwl_ecc_evt_t [CHAIN_STEPS-1:0]                    stage_tbl_ecc;
  nwl_ecc_evt_t [CHAIN_STEPS-1:0][ENGINE_COUNT-1:0] stage_ecc_evt;

  nwl_disp u_disp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_win_valid (i_win_valid),
      .i_win       (i_win),
      .i_port_table(i_port_table),
      .o_ctx_valid (ctx_valid[0]),
      .o_ctx       (ctx[0])
  );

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
  // Step positions
  // ===========================================================================
  // Position 0 is the dispatch register, position 8k + c is cycle c of step k
  // and position 8k + 8 the output register of step k.
  logic [ENGINE_COUNT-1:0][POSITIONS-1:0] pos_valid;
  logic [ENGINE_COUNT-1:0][POSITIONS-1:0] pos_bank;

  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_pos_engine
    for (genvar step = 0; step <= CHAIN_STEPS; step++) begin : g_pos_reg
      assign pos_valid[engine][STEP_CYCLES*step] = ctx_valid[step][engine];
      assign pos_bank[engine][STEP_CYCLES*step]  = ctx[step][engine].epoch[0];
    end
    for (genvar step = 0; step < CHAIN_STEPS; step++) begin : g_pos_step
      for (genvar cycle = 1; cycle <= LAST_CYCLE; cycle++) begin : g_pos_cycle
        assign pos_valid[engine][STEP_CYCLES*step+cycle] =
            g_stage[step].u_stage.g_engine[engine].u_step.valid_r[cycle];
        assign pos_bank[engine][STEP_CYCLES*step+cycle] =
            g_stage[step].u_stage.g_engine[engine].u_step.ctx_r[cycle].epoch[0];
      end
    end
  end

  // ===========================================================================
  // Count from dispatch to exit
  // ===========================================================================
  // steps_r is defined as in fv_nwl_front: windows read from the window FIFO
  // add, exits of the last step subtract.
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_r;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_in;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_out;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_steps;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      steps_in[bank] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        steps_in[bank] = steps_in[bank]
                       + SUM_BITS'(i_win_valid[lane] && (i_win[lane].epoch[0] == 1'(bank)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
    end else begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        steps_r[bank] <= steps_r[bank] + steps_in[bank] - steps_out[bank];
      end
    end
  end

  // Contexts of each bank, summed from the exit towards dispatch on top of
  // the number of exits so far. Each cycle then repeats the sums of the cycle
  // before term by term, one position further on, which keeps the induction
  // step local. The bank is read only where the context is valid.
  logic [BANK_COUNT-1:0][POSITIONS-1:0][SUM_BITS-1:0] slot_held;
  logic [BANK_COUNT-1:0][  POSITIONS:0][SUM_BITS-1:0] exit_sum;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0]                exit_base_r;

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_sum_bank
    for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_sum_pos
      logic [ENGINE_COUNT-1:0] held;

      for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_held
        logic held_bank;

        assign held_bank    = pos_valid[engine][pos] ? pos_bank[engine][pos] : 1'b0;
        assign held[engine] = pos_valid[engine][pos] && (held_bank == 1'(bank));
      end

      assign slot_held[bank][pos] = SUM_BITS'(held[0]) + SUM_BITS'(held[1]);
      assign exit_sum[bank][pos]  = exit_sum[bank][pos+1] + slot_held[bank][pos];
    end

    assign exit_sum[bank][POSITIONS] = exit_base_r[bank];
    assign steps_out[bank]           = slot_held[bank][DEPTH];
    assign held_steps[bank]          = exit_sum[bank][0] - exit_base_r[bank];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        exit_base_r[bank] <= '0;
      end else begin
        exit_base_r[bank] <= exit_sum[bank][DEPTH];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FORMAL
  logic init_r;

  // Yosys initial-state cell, defined in back.sby. Unlike a register with an
  // initial value it is low in every state of the induction, so the reset
  // assumptions below hold there too.
  fv_nwl_initstate u_initstate (.o_init(init_r));

  // Reset in the first cycle, and with RESET_ONCE in no other. A later reset
  // returns every control register of the design and every counter here to
  // its reset value, and the data registers it leaves are free in the first
  // cycle as well, so it reaches no state that a run without it does not.
  f_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  if (RESET_ONCE) begin : g_reset_once
    f_reset_once :
    assume property (@(posedge i_clk) init_r || i_rst_n);
  end

  // The count, the exits and the contexts are all registers, so the checks
  // hold in the first reset cycle as well and are made in every cycle but
  // the power-up one
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    f_steps :
    assert property (@(posedge i_clk) init_r || (steps_r[bank] == held_steps[bank]));

    f_exit_held :
    assert property (@(posedge i_clk) init_r || (steps_out[bank] <= steps_r[bank]));

    f_steps_bound :
    assert property (@(posedge i_clk) init_r || (steps_r[bank] <= SUM_BITS'(STEPS_HELD_MAX)));
  end

  c_two_banks :
  cover property (@(posedge i_clk) i_rst_n && (steps_out[0] != '0) && (steps_out[1] != '0));

  // Reach after a reset that cuts off contexts in flight
  if (!RESET_ONCE) begin : g_reset_cover
    logic rerun_r;

    always_ff @(posedge i_clk) begin
      if (init_r) begin
        rerun_r <= 1'b0;
      end else if (!i_rst_n && (steps_r != '0)) begin
        rerun_r <= 1'b1;
      end
    end

    c_reset_exit :
    cover property (@(posedge i_clk) !init_r && !i_rst_n && (steps_out[0] != '0)
                    && (steps_out[1] != '0));

    c_rerun_two_banks :
    cover property (@(posedge i_clk) i_rst_n && rerun_r && (steps_out[0] != '0)
                    && (steps_out[1] != '0));
  end
`else
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    a_steps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) steps_r[bank] == held_steps[bank]);

    a_steps_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      steps_r[bank] <= SUM_BITS'(STEPS_HELD_MAX));
  end
`endif

endmodule
