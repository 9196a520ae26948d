// =============================================================================
// fv_nwl_wfifo_ref.sv : Reference occupancy and numbering of the window FIFO
// =============================================================================

module fv_nwl_wfifo_ref
  import nwl_pkg::*;
#(
    parameter int ORD_BITS = $clog2(WFIFO_DEPTH) + 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [WFIFO_BANKS-1:0] i_wr_valid,

    output logic [$clog2(WFIFO_DEPTH + 1)-1:0] o_count,
    output logic [$clog2(WFIFO_DEPTH + 1)-1:0] o_pop_r,
    output logic [$clog2(WFIFO_BANKS + 1)-1:0] o_kept,
    output logic [               ORD_BITS-1:0] o_wr_ord,
    output logic [               ORD_BITS-1:0] o_pop_ord,
    output logic [               ORD_BITS-1:0] o_rd_ord
);

  localparam int READ_LANES = 2;
  localparam int COUNT_BITS = $clog2(WFIFO_DEPTH + 1);
  localparam int LANE_BITS = $clog2(WFIFO_BANKS + 1);

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  // Two entries leave every cycle the FIFO holds them, and a slot read in a
  // cycle can take a write in the same cycle. Writes are kept oldest lane
  // first while there is room.
  logic [COUNT_BITS-1:0] count_r;
  logic [COUNT_BITS-1:0] pop;
  logic [COUNT_BITS-1:0] room;
  logic [ LANE_BITS-1:0] writes;
  logic [ LANE_BITS-1:0] kept;

  always_comb begin
    pop    = (count_r > COUNT_BITS'(READ_LANES)) ? COUNT_BITS'(READ_LANES) : count_r;
    room   = COUNT_BITS'(WFIFO_DEPTH) - count_r + pop;
    writes = '0;
    for (int lane = 0; lane < WFIFO_BANKS; lane++) begin
      writes = writes + LANE_BITS'(i_wr_valid[lane]);
    end
    kept = (COUNT_BITS'(writes) > room) ? LANE_BITS'(room) : writes;
  end

  // ===========================================================================
  // Entry numbering
  // ===========================================================================
  // Kept entries are numbered in arrival order. The write number counts
  // entries kept, the pop number entries read from the RAM and the read number
  // entries shown on the read lanes.
  logic [COUNT_BITS-1:0] pop_r;
  logic [  ORD_BITS-1:0] wr_ord_r;
  logic [  ORD_BITS-1:0] pop_ord_r;
  logic [  ORD_BITS-1:0] rd_ord_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      pop_r     <= '0;
      wr_ord_r  <= '0;
      pop_ord_r <= '0;
      rd_ord_r  <= '0;
    end else begin
      count_r   <= count_r - pop + COUNT_BITS'(kept);
      pop_r     <= pop;
      wr_ord_r  <= wr_ord_r + ORD_BITS'(kept);
      pop_ord_r <= pop_ord_r + ORD_BITS'(pop);
      rd_ord_r  <= rd_ord_r + ORD_BITS'(pop_r);
    end
  end

  assign o_count   = count_r;
  assign o_pop_r   = pop_r;
  assign o_kept    = kept;
  assign o_wr_ord  = wr_ord_r;
  assign o_pop_ord = pop_ord_r;
  assign o_rd_ord  = rd_ord_r;

endmodule
