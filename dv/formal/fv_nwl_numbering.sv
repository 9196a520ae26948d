// =============================================================================
// fv_nwl_numbering.sv : Numbering rule on the window FIFO write lanes
// =============================================================================

module fv_nwl_numbering
  import nwl_pkg::*, fv_nwl_pkg::*;
#(
    parameter int LANES = WFIFO_BANKS
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [LANES-1:0]               i_valid,
    input logic [LANES-1:0][SEQ_BITS-1:0] i_seq,
    input logic [LANES-1:0][GAP_BITS-1:0] i_gap,

    output logic                o_ok,
    output logic [SEQ_BITS-1:0] o_last,
    output logic [SEQ_BITS-1:0] o_last_r
);

  // ===========================================================================
  // Rule
  // ===========================================================================
  // Lanes fill from lane 0 up, and every window written follows the one
  // before it by one plus its gap. The first after reset follows -1.
  logic [SEQ_BITS-1:0] last_r;
  logic [SEQ_BITS-1:0] last;
  logic                ok;

  always_comb begin
    last = last_r;
    ok   = ((i_valid + 1'b1) & i_valid) == '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_valid[lane]) begin
        ok   = ok && seq_follows(last, i_seq[lane], i_gap[lane]);
        last = i_seq[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '1;
    end else begin
      last_r <= last;
    end
  end

  assign o_ok     = ok;
  assign o_last   = last;
  assign o_last_r = last_r;

endmodule
