// =============================================================================
// fv_nwl_track_held.sv : Followed number, chosen freely and then held
// =============================================================================

module fv_nwl_track_held #(
    parameter int TRACK_BITS = 32
) (
    input logic                  i_clk,
    input logic                  i_init,
    input logic [TRACK_BITS-1:0] i_track
);

  logic [TRACK_BITS-1:0] track_r;

  always_ff @(posedge i_clk) begin
    track_r <= i_track;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Free in the power-up cycle, the same value in every later one
  f_track_held :
  assume property (@(posedge i_clk) i_init || (i_track == track_r));

endmodule
