// =============================================================================
// fv_nwl_reset_once.sv : Initial state and reset rule of the step proofs
// =============================================================================

module fv_nwl_reset_once #(
    // Read only by the formal checks
    /* verilator lint_off UNUSEDPARAM */
    parameter bit RESET_ONCE = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init
);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FORMAL
  // Yosys initial-state cell, defined in the .sby script since read_slang has
  // no $initstate. Unlike a register with an initial value it is low in every
  // state of the induction, so the reset assumptions below hold there too.
  fv_nwl_initstate u_initstate (.o_init(o_init));

  // Reset in the first cycle, and with RESET_ONCE in no other. A later reset
  // returns every control register of the design and every harness counter
  // to its reset value, and the data registers it leaves are free in the
  // first cycle as well, so it reaches no state that a run without it does
  // not.
  f_reset_first :
  assume property (@(posedge i_clk) !o_init || !i_rst_n);

  if (RESET_ONCE) begin : g_reset_once
    f_reset_once :
    assume property (@(posedge i_clk) o_init || i_rst_n);
  end
`else
  assign o_init = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = i_clk ^ i_rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
