// =============================================================================
// fv_nwl_step_count.sv : Packets from dispatch to exit, per bank
// =============================================================================

module fv_nwl_step_count
  import nwl_pkg::*, fv_nwl_pkg::*;
#(
    parameter int SUM_BITS  = INFLIGHT_BITS,
    // Asserts the bounds when set and assumes them when clear
    /* verilator lint_off UNUSEDPARAM */
    parameter bit GUARANTEE = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_init,
    input logic     [           1:0]               i_win_valid,
    input nwl_win_t [           1:0]               i_win,
    input logic     [BANK_COUNT-1:0][SUM_BITS-1:0] i_exit_count,

    output logic [BANK_COUNT-1:0][SUM_BITS-1:0] o_win_count,
    output logic [BANK_COUNT-1:0][SUM_BITS-1:0] o_count
);

  localparam int LANES = 2;

  // ===========================================================================
  // Count
  // ===========================================================================
  // Windows read from the window FIFO add, exits of the last step subtract
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_r;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_in;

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
        steps_r[bank] <= steps_r[bank] + steps_in[bank] - i_exit_count[bank];
      end
    end
  end

  assign o_win_count = steps_in;
  assign o_count     = steps_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The count, the exits and the contexts are all registers, so the bounds
  // hold in the first reset cycle as well and are taken in every cycle but
  // the power-up one, where steps_r still holds any value
`ifdef FORMAL
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    if (GUARANTEE) begin : g_assert
      f_exit_held :
      assert property (@(posedge i_clk) i_init || (i_exit_count[bank] <= steps_r[bank]));

      f_steps_bound :
      assert property (@(posedge i_clk) i_init || (steps_r[bank] <= SUM_BITS'(STEPS_HELD_MAX)));
    end else begin : g_assume
      f_exit_held :
      assume property (@(posedge i_clk) i_init || (i_exit_count[bank] <= steps_r[bank]));

      f_steps_bound :
      assume property (@(posedge i_clk) i_init || (steps_r[bank] <= SUM_BITS'(STEPS_HELD_MAX)));
    end
  end
`else
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_init;
  assign unused_init = i_init;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    if (GUARANTEE) begin : g_assert
      a_exit_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_exit_count[bank] <= steps_r[bank]);

      a_steps_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        steps_r[bank] <= SUM_BITS'(STEPS_HELD_MAX));
    end else begin : g_assume
      a_exit_held :
      assume property (@(posedge i_clk) disable iff (!i_rst_n) i_exit_count[bank] <= steps_r[bank]);

      a_steps_bound :
      assume property (@(posedge i_clk) disable iff (!i_rst_n)
        steps_r[bank] <= SUM_BITS'(STEPS_HELD_MAX));
    end
  end
`endif

endmodule
