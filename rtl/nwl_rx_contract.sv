// =============================================================================
// nwl_rx_contract.sv : Traffic contract monitor and window FIFO check
// =============================================================================

module nwl_rx_contract
  import nwl_pkg::*;
#(
    localparam int WIN_COUNT_BITS = $clog2(WFIFO_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SEG_COUNT-1:0]                 i_seg_valid,
    input logic [SEG_COUNT-1:0]                 i_seg_start,
    input logic [SEG_COUNT-1:0]                 i_seg_end,
    input logic [SEG_COUNT-1:0][EMPTY_BITS-1:0] i_seg_empty,

    input logic [               2:0] i_win_drop,
    input logic [WIN_COUNT_BITS-1:0] i_win_count
);

`ifndef SYNTHESIS
  // ===========================================================================
  // Contract figures
  // ===========================================================================
  localparam int BEAT_STARTS = 2;
  localparam int DEFICIT_LIMIT = 16;
  localparam int DEFICIT_BITS = $clog2(DEFICIT_LIMIT + SEG_COUNT + 1);
  localparam int COUNT_BITS = $clog2(SEG_COUNT + 1);
  localparam int FILL_BITS = $clog2(WIN_SEGS + 1);
  localparam int AGE_BITS = $clog2(WAIT_LIMIT + 1);

  // ===========================================================================
  // Monitor state
  // ===========================================================================
  logic                    open_r;
  logic                    open_nxt;
  logic [   FILL_BITS-1:0] fill_r;
  logic [   FILL_BITS-1:0] fill_nxt;
  logic [    AGE_BITS-1:0] age_r;
  logic [    AGE_BITS-1:0] age_nxt;
  logic [DEFICIT_BITS-1:0] deficit_r;
  logic [DEFICIT_BITS-1:0] deficit_nxt;
  logic                    broken_r;

  // ===========================================================================
  // Beat scan
  // ===========================================================================
  logic [  COUNT_BITS-1:0] start_count;
  logic                    started;
  logic                    open_start;
  logic                    orphan;
  logic                    short_packet;
  logic                    late_window;
  logic                    many_starts;
  logic                    over_rate;
  logic                    contract_break;

  // fill counts the segments of the open packet up to its window size, so a
  // packet that ends at fill 0, or at fill 1 with empty bytes, is below 64 bytes
  always_comb begin
    logic [DEFICIT_BITS:0] deficit_sum;

    open_nxt     = open_r;
    fill_nxt     = fill_r;
    start_count  = '0;
    started      = 1'b0;
    open_start   = 1'b0;
    orphan       = 1'b0;
    short_packet = 1'b0;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      if (i_seg_valid[seg]) begin
        if (i_seg_start[seg]) begin
          start_count = start_count + COUNT_BITS'(1);
          started     = 1'b1;
          open_start  = open_start | open_nxt;
          open_nxt    = 1'b1;
          fill_nxt    = '0;
        end else if (!open_nxt) begin
          orphan = 1'b1;
        end
        if (open_nxt) begin
          if (i_seg_end[seg]) begin
            short_packet = short_packet | (fill_nxt == '0)
                           | ((fill_nxt == FILL_BITS'(1)) && (i_seg_empty[seg] != '0));
            open_nxt = 1'b0;
          end
          if (fill_nxt != FILL_BITS'(WIN_SEGS)) begin
            fill_nxt = fill_nxt + FILL_BITS'(1);
          end
        end
      end
    end

    // Window age in beats after the start beat
    if (started) begin
      age_nxt = AGE_BITS'(1);
    end else if (age_r != AGE_BITS'(WAIT_LIMIT)) begin
      age_nxt = age_r + AGE_BITS'(1);
    end else begin
      age_nxt = age_r;
    end
    late_window = !started && open_nxt && (fill_nxt != FILL_BITS'(WIN_SEGS))
                  && (age_r == AGE_BITS'(WAIT_LIMIT));

    // Running deficit against two starts a beat, held just past the limit
    deficit_sum = (DEFICIT_BITS + 1)'(deficit_r) + (DEFICIT_BITS + 1)'(start_count);
    if (deficit_sum <= (DEFICIT_BITS + 1)'(BEAT_STARTS)) begin
      deficit_nxt = '0;
    end else if (deficit_sum > (DEFICIT_BITS + 1)'(DEFICIT_LIMIT + BEAT_STARTS)) begin
      deficit_nxt = DEFICIT_BITS'(DEFICIT_LIMIT + 1);
    end else begin
      deficit_nxt = DEFICIT_BITS'(deficit_sum - (DEFICIT_BITS + 1)'(BEAT_STARTS));
    end

    many_starts    = start_count > COUNT_BITS'(MAX_STARTS);
    over_rate      = deficit_nxt > DEFICIT_BITS'(DEFICIT_LIMIT);
    contract_break = many_starts | over_rate | open_start | orphan | short_packet | late_window;
  end

  // The bus is ignored in reset, as in nwl_rx
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= 1'b0;
      fill_r    <= '0;
      age_r     <= '0;
      deficit_r <= '0;
      broken_r  <= 1'b0;
    end else begin
      open_r    <= open_nxt;
      fill_r    <= fill_nxt;
      age_r     <= age_nxt;
      deficit_r <= deficit_nxt;
      broken_r  <= broken_r | contract_break;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // A drop shows here three cycles after the beat that caused it, so a break
  // in those cycles already turns the check off. That only loses checks.
  a_no_win_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !broken_r |-> (i_win_drop == '0));

  a_win_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !broken_r |-> (i_win_count < WIN_COUNT_BITS'(WFIFO_DEPTH)));

  c_deficit_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !broken_r && (deficit_r == DEFICIT_BITS'(DEFICIT_LIMIT)));

  c_four_starts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !broken_r && !contract_break && (start_count == COUNT_BITS'(MAX_STARTS)));

  c_break_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) broken_r && (i_win_drop != '0));
`endif

endmodule

`ifndef SYNTHESIS
bind nwl_rx nwl_rx_contract u_contract (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_seg_valid(i_seg_valid),
    .i_seg_start(i_seg_start),
    .i_seg_end  (i_seg_end),
    .i_seg_empty(i_seg_empty),
    .i_win_drop (o_evt.fifo_drop),
    .i_win_count(u_wfifo.count_r)
);
`endif
