// =============================================================================
// fv_nwl_reset_first.sv : Power-up flag and reset in the first cycle
// =============================================================================

module fv_nwl_reset_first (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init
);

  // The power-up cycle has no defined state, so a flag that starts high
  // leaves it out
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign o_init = init_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Simulation drives its own reset sequence, so only the proofs take this
`ifdef FORMAL
  f_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
`else
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_reset;
  assign unused_reset = i_rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
