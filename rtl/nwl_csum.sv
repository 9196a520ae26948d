// =============================================================================
// nwl_csum.sv : Header checksum of one step
// =============================================================================

module nwl_csum
  import nwl_pkg::*;
(
    input logic i_clk,

    // Cycle 4
    input logic [ REGION_BITS-1:0] i_region,
    input logic [REGION_BYTES-1:0] i_avail,

    // Cycle 8
    input  logic [VALUE_BITS-1:0] i_size,
    output logic                  o_pass,
    output logic                  o_touch_unavail
);

  localparam int BYTE_BITS = 8;
  localparam int WORD_COUNT = REGION_BYTES / 2;
  localparam int PREFIX_LEVELS = $clog2(WORD_COUNT);
  localparam int LANE_BITS = BYTE_BITS + PREFIX_LEVELS;
  localparam int UPPER_BITS = LANE_BITS + 1;
  localparam int COUNT_BITS = $clog2(REGION_BYTES + 1);
  localparam int SIZE_SLOTS = 1 << COUNT_BITS;
  localparam int HOLD_CYCLES = 4;
  localparam int HALF_BITS = 16;

  // The region is held by nwl_loc for cycle 4 only, so every sum is reduced
  // to its pass bit in that cycle, and only the 64 pass bits and the count of
  // available bytes travel on to the size in cycle 8.
  //
  // The byte of a high lane (region byte 2i) weighs 256 and the byte of a low
  // lane (byte 2i + 1) weighs 1. The sum over bytes 0 to n - 1 is 256 H + L,
  // with H and L the 13-bit lane sums, and an odd n takes one more high byte
  // than low bytes, which is the zero pad. The sum T is below 2^21, so the
  // end-around fold is 0xFFFF exactly when T[15:0] + T[20:16] is 0xFFFF. That
  // sum cannot carry, so it is the comparison T[15:0] == ~T[20:16], and T = 0
  // (a zero or empty range) fails it.

  // ===========================================================================
  // Cycle 4: lane prefix sums
  // ===========================================================================
  logic [PREFIX_LEVELS:0][WORD_COUNT-1:0][LANE_BITS-1:0] high_tree;
  logic [PREFIX_LEVELS:0][WORD_COUNT-1:0][LANE_BITS-1:0] low_tree;
  logic [ WORD_COUNT-1:0][ LANE_BITS-1:0]                high_sum;
  logic [ WORD_COUNT-1:0][ LANE_BITS-1:0]                low_sum;

  always_comb begin
    high_tree = '0;
    low_tree  = '0;
    for (int i = 0; i < WORD_COUNT; i++) begin
      high_tree[0][i] = LANE_BITS'(i_region[(2*i)*BYTE_BITS+:BYTE_BITS]);
      low_tree[0][i]  = LANE_BITS'(i_region[(2*i+1)*BYTE_BITS+:BYTE_BITS]);
    end
    for (int level = 1; level <= PREFIX_LEVELS; level++) begin
      for (int i = 0; i < WORD_COUNT; i++) begin
        int half;
        int left;
        half = 1 << (level - 1);
        left = ((i / half) * half) - 1;
        if (((i / half) % 2) == 1) begin
          high_tree[level][i] = high_tree[level-1][i] + high_tree[level-1][left];
          low_tree[level][i]  = low_tree[level-1][i] + low_tree[level-1][left];
        end else begin
          high_tree[level][i] = high_tree[level-1][i];
          low_tree[level][i]  = low_tree[level-1][i];
        end
      end
    end
    high_sum = high_tree[PREFIX_LEVELS];
    low_sum  = low_tree[PREFIX_LEVELS];
  end

  // ===========================================================================
  // Cycle 4: pass bit of every size, available byte count
  // ===========================================================================
  function automatic logic sum_passes(input logic [LANE_BITS-1:0] high,
                                      input logic [LANE_BITS-1:0] low);
    logic [UPPER_BITS-1:0] upper;
    logic [ HALF_BITS-1:0] fold;
    upper = UPPER_BITS'(high) + UPPER_BITS'(low[LANE_BITS-1:BYTE_BITS]);
    fold  = HALF_BITS'(upper[UPPER_BITS-1:HALF_BITS-BYTE_BITS]);
    return {upper[HALF_BITS-BYTE_BITS-1:0], low[BYTE_BITS-1:0]} == ~fold;
  endfunction

  logic [REGION_BYTES-1:0] pass_nxt;
  logic [  COUNT_BITS-1:0] count_nxt;

  // Size 2i + 1 is pass_nxt[2i], size 2i + 2 is pass_nxt[2i + 1]
  always_comb begin
    for (int i = 0; i < WORD_COUNT; i++) begin
      if (i == 0) begin
        pass_nxt[2*i] = sum_passes(high_sum[i], '0);
      end else begin
        pass_nxt[2*i] = sum_passes(high_sum[i], low_sum[i-1]);
      end
      pass_nxt[2*i+1] = sum_passes(high_sum[i], low_sum[i]);
    end
  end

  // Available bytes are a prefix, so the count is a thermometer decode
  always_comb begin
    for (int b = 0; b < COUNT_BITS; b++) begin
      count_nxt[b] = 1'b0;
      for (int top = (1 << b) - 1; top < REGION_BYTES; top += 2 << b) begin
        if ((top + (1 << b)) < REGION_BYTES) begin
          count_nxt[b] = count_nxt[b] || (i_avail[top] && !i_avail[top+(1<<b)]);
        end else begin
          count_nxt[b] = count_nxt[b] || i_avail[top];
        end
      end
    end
  end

  // ===========================================================================
  // Cycles 5 to 8: hold
  // ===========================================================================
  logic [HOLD_CYCLES-1:0][REGION_BYTES-1:0] pass_r;
  logic [HOLD_CYCLES-1:0][  COUNT_BITS-1:0] count_r;

  always_ff @(posedge i_clk) begin
    pass_r  <= {pass_r[HOLD_CYCLES-2:0], pass_nxt};
    count_r <= {count_r[HOLD_CYCLES-2:0], count_nxt};
  end

  // ===========================================================================
  // Cycle 8: select by size
  // ===========================================================================
  logic [SIZE_SLOTS-1:0] size_pass;
  logic                  size_fits;
  logic                  size_whole;
  logic [COUNT_BITS-1:0] range_end;

  always_comb begin
    size_pass  = SIZE_SLOTS'({pass_r[HOLD_CYCLES-1], 1'b0});
    size_fits  = i_size[VALUE_BITS-1:COUNT_BITS] == '0;
    size_whole = i_size[VALUE_BITS-1:COUNT_BITS-1] != '0;
    range_end  = size_whole ? COUNT_BITS'(REGION_BYTES) : i_size[COUNT_BITS-1:0];
  end

  assign o_pass          = size_fits && size_pass[i_size[COUNT_BITS-1:0]];
  assign o_touch_unavail = range_end > count_r[HOLD_CYCLES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic avail_prefix;
  assign avail_prefix = ((i_avail + REGION_BYTES'(1'b1)) & i_avail) == '0;

  // The decode holds for a prefix, which nwl_step checks on every packet
  a_count :
  assert property (@(posedge i_clk) avail_prefix |-> (int'(count_nxt) == $countones(i_avail)));
`endif

endmodule
