// =============================================================================
// nwl_loc.sv : Region select and byte availability
// =============================================================================

module nwl_loc
  import nwl_pkg::*;
(
    input  logic                       i_clk,
    input  logic [       WIN_BITS-1:0] i_window,
    input  logic [   WIN_LEN_BITS-1:0] i_win_len,
    input  logic [    OFFSET_BITS-1:0] i_offset,
    input  logic [REGION_OFF_BITS-1:0] i_region_off,
    output logic [    REGION_BITS-1:0] o_region,
    output logic [   REGION_BYTES-1:0] o_avail
);

  localparam int BYTE_BITS = 8;
  localparam int START_BITS = OFFSET_BITS + 1;
  localparam int SHIFT_LEVELS = $clog2(WIN_BYTES);
  localparam int COUNT_BITS = WIN_LEN_BITS;

  localparam logic [COUNT_BITS-1:0] WIN_LIMIT = COUNT_BITS'(WIN_BYTES);

  logic [  START_BITS-1:0] start;
  logic [  COUNT_BITS-1:0] limit;
  logic                    in_window;
  logic [  COUNT_BITS-1:0] avail_count;
  logic [    WIN_BITS-1:0] shifted     [SHIFT_LEVELS+1];

  logic [ REGION_BITS-1:0] region_nxt;
  logic [REGION_BYTES-1:0] avail_nxt;
  logic [ REGION_BITS-1:0] region_r;
  logic [REGION_BYTES-1:0] avail_r;

  // ===========================================================================
  // Region start and available length
  // ===========================================================================
  always_comb begin
    start       = START_BITS'(i_offset) + START_BITS'(i_region_off);
    limit       = (i_win_len > WIN_LIMIT) ? WIN_LIMIT : i_win_len;
    in_window   = start < START_BITS'(limit);
    avail_count = limit - start[COUNT_BITS-1:0];
  end

  // ===========================================================================
  // Byte shifter, low start bits first
  // ===========================================================================
  assign shifted[0] = i_window;

  for (genvar level = 0; level < SHIFT_LEVELS; level++) begin : g_shift
    assign shifted[level+1] = start[level] ? (shifted[level] >> (BYTE_BITS << level))
                                           : shifted[level];
  end

  // ===========================================================================
  // Availability and zero fill
  // ===========================================================================
  always_comb begin
    for (int j = 0; j < REGION_BYTES; j++) begin
      avail_nxt[j] = in_window && (j < int'(avail_count));
      region_nxt[j*BYTE_BITS+:BYTE_BITS] =
        avail_nxt[j] ? shifted[SHIFT_LEVELS][j*BYTE_BITS+:BYTE_BITS] : '0;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    region_r <= region_nxt;
    avail_r  <= avail_nxt;
  end

  assign o_region = region_r;
  assign o_avail  = avail_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Available bytes form a prefix of the region
  a_avail_prefix :
  assert property (@(posedge i_clk) ((avail_nxt + REGION_BYTES'(1'b1)) & avail_nxt) == '0);

  // Nothing is available past the window
  a_avail_in_window :
  assert property (@(posedge i_clk) !in_window |-> (avail_nxt == '0));

  // Unavailable bytes read as zero
  for (genvar j = 0; j < REGION_BYTES; j++) begin : g_zero_check
    a_unavail_zero :
    assert property (@(posedge i_clk) !avail_nxt[j] |-> (region_nxt[j*BYTE_BITS+:BYTE_BITS] == '0));
  end
`endif

endmodule
