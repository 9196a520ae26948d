// =============================================================================
// fv_nwl_back.sv : Formal harness for in-flight counts from dispatch to exit
// =============================================================================

module fv_nwl_back
  import nwl_pkg::*;
#(
    parameter int CHAIN_STEPS = STEP_COUNT,
    parameter bit RESET_ONCE  = 1'b1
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
  localparam int DEPTH = STEP_CYCLES * CHAIN_STEPS;
  localparam int POSITIONS = DEPTH + 1;
  localparam int SUM_BITS = INFLIGHT_BITS + 3;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                                       init_r;
  logic     [ENGINE_COUNT-1:0][POSITIONS-1:0] pos_valid;
  nwl_ctx_t [ENGINE_COUNT-1:0][POSITIONS-1:0] pos_ctx;

  fv_nwl_reset_once #(
      .RESET_ONCE(RESET_ONCE)
  ) u_reset_once (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_init (init_r)
  );

  fv_nwl_steps #(
      .CHAIN_STEPS(CHAIN_STEPS)
  ) u_steps (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_win_valid (i_win_valid),
      .i_win       (i_win),
      .i_port_table(i_port_table),
      .i_tbl_req   (i_tbl_req),
      .o_pos_valid (pos_valid),
      .o_pos_ctx   (pos_ctx)
  );

  // ===========================================================================
  // Count from dispatch to exit
  // ===========================================================================
  // The same count as fv_nwl_front takes, with its bounds asserted here
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_r;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_out;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_steps;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_in;
  /* verilator lint_on UNUSEDSIGNAL */

  fv_nwl_step_count #(
      .SUM_BITS (SUM_BITS),
      .GUARANTEE(1'b1)
  ) u_count (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (init_r),
      .i_win_valid (i_win_valid),
      .i_win       (i_win),
      .i_exit_count(steps_out),
      .o_win_count (steps_in),
      .o_count     (steps_r)
  );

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

        assign held_bank    = pos_valid[engine][pos] ? pos_ctx[engine][pos].epoch[0] : 1'b0;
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
  // Registers only, so checked in every cycle but the power-up one. The
  // exit and bound checks are made in u_count.
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    f_steps :
    assert property (@(posedge i_clk) init_r || (steps_r[bank] == held_steps[bank]));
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
  end
`endif

endmodule
