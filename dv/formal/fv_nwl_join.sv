// =============================================================================
// fv_nwl_join.sv : Formal harness joining the order and numbering links
// =============================================================================

module fv_nwl_join
  import nwl_pkg::*, fv_nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [ WFIFO_BANKS-1:0]               i_wr_valid,
    input logic [ WFIFO_BANKS-1:0][SEQ_BITS-1:0] i_wr_seq,
    input logic [ WFIFO_BANKS-1:0][GAP_BITS-1:0] i_wr_gap,
    input logic [             1:0][SEQ_BITS-1:0] i_rd_seq,
    input logic [             1:0][GAP_BITS-1:0] i_rd_gap,
    input logic [ENGINE_COUNT-1:0]               i_exit_valid,
    input logic [ENGINE_COUNT-1:0][SEQ_BITS-1:0] i_exit_seq,
    input logic [ENGINE_COUNT-1:0][GAP_BITS-1:0] i_exit_gap,
    input logic [             1:0][  SEQ_BITS:0] i_merge_distance,
    input logic [             1:0]               i_res_drop,
    input logic [             1:0]               i_res_valid,
    input logic [             1:0][SEQ_BITS-1:0] i_res_seq,
    input logic [             1:0][GAP_BITS-1:0] i_res_gap,
    input logic                                  i_res_ready,
    input logic                                  i_pick_window,
    input logic                                  i_pick_first,
    input logic                                  i_pick_second,
    input logic                                  i_pick_reset,
    input logic [             1:0]               i_pick_lane
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int LANES = 2;
  localparam int LANE_BITS = 2;
  localparam int WR_LANES = WFIFO_BANKS;
  localparam int WR_LANE_BITS = $clog2(WR_LANES + 1);
  localparam int COUNT_BITS = $clog2(WFIFO_DEPTH + 1);
  localparam int WIN_ORD_BITS = $clog2(WFIFO_DEPTH) + 2;
  localparam int RES_ORD_BITS = $clog2(RFIFO_DEPTH) + 2;
  localparam int DISTANCE_BITS = SEQ_BITS + 1;
  localparam int CHAIN_LIMIT = BANK_COUNT * ENGINE_COUNT * (STEP_COUNT * STEP_CYCLES + 1);
  localparam int RES_LIMIT = RFIFO_DEPTH + 2 * LANES;

  localparam logic [SEQ_BITS-1:0] SEQ_BEFORE = '1;
  localparam logic [DISTANCE_BITS-1:0] DISTANCE_WRAP = DISTANCE_BITS'(1) << SEQ_BITS;
  localparam logic [DISTANCE_BITS-1:0] DISTANCE_SATURATED = DISTANCE_BITS'(GAP_MAX) + 1'b1;

  // Pair states
  localparam logic [1:0] PAIR_NONE = 2'd0;
  localparam logic [1:0] PAIR_FIRST = 2'd1;
  localparam logic [1:0] PAIR_BOTH = 2'd2;

  // Place of a followed window
  localparam logic [1:0] AT_NONE = 2'd0;
  localparam logic [1:0] AT_WFIFO = 2'd1;
  localparam logic [1:0] AT_CHAIN = 2'd2;
  localparam logic [1:0] AT_PAST = 2'd3;

  // Place of a followed result
  localparam logic [1:0] HELD_NONE = 2'd0;
  localparam logic [1:0] HELD_FIFO = 2'd1;
  localparam logic [1:0] HELD_TAKEN = 2'd2;

  // ===========================================================================
  // Gap and distance arithmetic
  // ===========================================================================
  // A distance counts the sequence numbers from one entry to the next, lost
  // ones included. It saturates at 2^32, where the number has wrapped.
  function automatic logic [DISTANCE_BITS-1:0] distance_sum(input logic [DISTANCE_BITS-1:0] base,
                                                            input logic [DISTANCE_BITS-1:0] extra);
    logic [DISTANCE_BITS:0] total;
    total = (DISTANCE_BITS + 1)'(base) + (DISTANCE_BITS + 1)'(extra);
    return (total > (DISTANCE_BITS + 1)'(DISTANCE_WRAP)) ? DISTANCE_WRAP : total[DISTANCE_BITS-1:0];
  endfunction

  function automatic logic [DISTANCE_BITS-1:0] distance_of(input logic [GAP_BITS-1:0] gap);
    return DISTANCE_BITS'(gap) + 1'b1;
  endfunction

  function automatic logic [GAP_BITS-1:0] gap_of(input logic [DISTANCE_BITS-1:0] distance);
    return (distance > DISTANCE_BITS'(GAP_MAX)) ? GAP_MAX : distance[GAP_BITS-1:0];
  endfunction

  // Numbering rule from one entry to the next over the given distance
  function automatic logic follows(input logic [SEQ_BITS-1:0] prev_seq,
                                   input logic [SEQ_BITS-1:0] seq, input logic [GAP_BITS-1:0] gap,
                                   input logic [DISTANCE_BITS-1:0] distance);
    logic numbered;
    numbered = (distance == DISTANCE_WRAP) || (seq == prev_seq + distance[SEQ_BITS-1:0]);
    if (gap == GAP_MAX) begin
      return numbered && (distance >= DISTANCE_SATURATED) && (distance <= DISTANCE_WRAP);
    end
    return numbered && (distance == distance_of(gap));
  endfunction

  // ===========================================================================
  // Receive numbering at the window FIFO write lanes
  // ===========================================================================
  logic [SEQ_BITS-1:0] rx_last_r;
  logic                rx_ok;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEQ_BITS-1:0] rx_last;
  /* verilator lint_on UNUSEDSIGNAL */

  fv_nwl_numbering #(
      .LANES(WR_LANES)
  ) u_rx_numbering (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_wr_valid),
      .i_seq   (i_wr_seq),
      .i_gap   (i_wr_gap),
      .o_ok    (rx_ok),
      .o_last  (rx_last),
      .o_last_r(rx_last_r)
  );

  // ===========================================================================
  // Window FIFO occupancy
  // ===========================================================================
  logic [  COUNT_BITS-1:0] wfifo_count_r;
  logic [  COUNT_BITS-1:0] wfifo_pop_r;
  logic [WIN_ORD_BITS-1:0] wfifo_wr_ord_r;
  logic [WIN_ORD_BITS-1:0] wfifo_pop_ord_r;
  logic [WIN_ORD_BITS-1:0] wfifo_rd_ord_r;
  logic [WR_LANE_BITS-1:0] wfifo_kept;

  fv_nwl_wfifo_ref #(
      .ORD_BITS(WIN_ORD_BITS)
  ) u_wfifo_ref (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_wr_valid),
      .o_count   (wfifo_count_r),
      .o_pop_r   (wfifo_pop_r),
      .o_kept    (wfifo_kept),
      .o_wr_ord  (wfifo_wr_ord_r),
      .o_pop_ord (wfifo_pop_ord_r),
      .o_rd_ord  (wfifo_rd_ord_r)
  );

  // ===========================================================================
  // Window FIFO keep, gap carry and the window pair
  // ===========================================================================
  // A dropped window adds one plus its gap to the carry and its distance to
  // the distance lost since the last kept window. The next kept window takes
  // both. The window pair is a kept window chosen freely and the kept window
  // after it, or number -1 and the first kept window after reset.
  logic [     GAP_BITS-1:0]                    win_carry_r;
  logic [DISTANCE_BITS-1:0]                    win_lost_r;
  logic [     SEQ_BITS-1:0]                    win_last_r;
  logic                                        win_any_r;
  logic [     WR_LANES-1:0]                    win_keep;
  logic [     WR_LANES-1:0][     GAP_BITS-1:0] win_gap;
  logic [     WR_LANES-1:0][DISTANCE_BITS-1:0] win_distance;
  logic [     GAP_BITS-1:0]                    win_carry;
  logic [DISTANCE_BITS-1:0]                    win_lost;
  logic [     SEQ_BITS-1:0]                    win_last;
  logic                                        win_ok;
  logic [              1:0]                    win_pair_phase_r;
  logic [              1:0]                    win_pair_phase;
  logic                                        win_pair_reset;
  logic                                        win_pair_first;
  logic                                        win_pair_second;
  logic [              1:0]                    win_pair_first_lane;
  logic [              1:0]                    win_pair_second_lane;

  always_comb begin
    win_carry = win_carry_r;
    win_lost = win_lost_r;
    win_last = win_last_r;
    win_ok = 1'b1;
    win_pair_reset       = i_rst_n && (win_pair_phase_r == PAIR_NONE) && i_pick_window
                         && i_pick_reset && !win_any_r;
    win_pair_phase = win_pair_reset ? PAIR_FIRST : win_pair_phase_r;
    win_pair_first = 1'b0;
    win_pair_second = 1'b0;
    win_pair_first_lane = '0;
    win_pair_second_lane = '0;
    for (int lane = 0; lane < WR_LANES; lane++) begin
      win_keep[lane]     = i_wr_valid[lane] && (WR_LANE_BITS'(lane) < wfifo_kept);
      win_gap[lane]      = gap_sum(i_wr_gap[lane], win_carry, 2'd0);
      win_distance[lane] = distance_sum(win_lost, distance_of(i_wr_gap[lane]));
      if (win_keep[lane]) begin
        win_ok    = win_ok && follows(win_last, i_wr_seq[lane], win_gap[lane], win_distance[lane]);
        win_carry = '0;
        win_lost  = '0;
        win_last  = i_wr_seq[lane];

        // Pair choice
        if (win_pair_phase == PAIR_FIRST) begin
          win_pair_second      = 1'b1;
          win_pair_second_lane = 2'(lane);
          win_pair_phase       = PAIR_BOTH;
        end else if (i_rst_n && (win_pair_phase == PAIR_NONE) && i_pick_window && !i_pick_reset
                     && (i_pick_lane == 2'(lane))) begin
          win_pair_first      = 1'b1;
          win_pair_first_lane = 2'(lane);
          win_pair_phase      = PAIR_FIRST;
        end
      end else if (i_wr_valid[lane]) begin
        win_carry = gap_sum(win_carry, i_wr_gap[lane], 2'd1);
        win_lost  = win_distance[lane];
      end
    end
  end

  // ===========================================================================
  // Window FIFO read lanes, dispatch and exit of the last step
  // ===========================================================================
  // The exit lanes are named by the turn of the chain statement, the result
  // FIFO input below by the turn of nwl_out, and their agreement is checked.
  logic [    LANES-1:0]                   read_valid;
  logic [LANE_BITS-1:0]                   read_count;
  logic [    LANES-1:0][WIN_ORD_BITS-1:0] read_ord;
  logic [ SEQ_BITS-1:0]                   read_last_r;
  logic [ SEQ_BITS-1:0]                   chain_in_r;
  logic [ SEQ_BITS-1:0]                   chain_out_r;
  logic                                   chain_turn_r;
  logic [    LANES-1:0]                   exit_valid;
  logic [    LANES-1:0][    SEQ_BITS-1:0] exit_seq;
  logic [    LANES-1:0][    GAP_BITS-1:0] exit_gap;
  logic [LANE_BITS-1:0]                   exit_count;

  always_comb begin
    read_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      read_valid[lane] = COUNT_BITS'(lane) < wfifo_pop_r;
      read_ord[lane]   = wfifo_rd_ord_r + WIN_ORD_BITS'(lane);
      read_count       = read_count + LANE_BITS'(read_valid[lane]);
    end

    exit_valid[0] = i_exit_valid[chain_turn_r];
    exit_valid[1] = i_exit_valid[!chain_turn_r];
    exit_seq[0]   = i_exit_seq[chain_turn_r];
    exit_seq[1]   = i_exit_seq[!chain_turn_r];
    exit_gap[0]   = i_exit_gap[chain_turn_r];
    exit_gap[1]   = i_exit_gap[!chain_turn_r];
    exit_count    = LANE_BITS'(exit_valid[0]) + LANE_BITS'(exit_valid[1]);
  end

  // ===========================================================================
  // Result FIFO input in the merge order of nwl_out
  // ===========================================================================
  logic                               merge_turn_r;
  logic [ SEQ_BITS-1:0]               merge_next_r;
  logic [ SEQ_BITS-1:0]               merge_last_r;
  logic                               merge_any_r;
  logic [    LANES-1:0]               merge_valid;
  logic [    LANES-1:0][SEQ_BITS-1:0] merge_seq;
  logic [    LANES-1:0][GAP_BITS-1:0] merge_gap;
  logic [LANE_BITS-1:0]               merge_count;

  always_comb begin
    merge_valid[0] = i_exit_valid[merge_turn_r];
    merge_valid[1] = i_exit_valid[!merge_turn_r];
    merge_seq[0]   = i_exit_seq[merge_turn_r];
    merge_seq[1]   = i_exit_seq[!merge_turn_r];
    merge_gap[0]   = i_exit_gap[merge_turn_r];
    merge_gap[1]   = i_exit_gap[!merge_turn_r];
    merge_count    = LANE_BITS'(merge_valid[0]) + LANE_BITS'(merge_valid[1]);
  end

  // ===========================================================================
  // Window pair on its way
  // ===========================================================================
  // Entry 0 is the first window of the pair and entry 1 the second. The
  // number -1 stands at entry number -1 and dispatch number -1, already past
  // the steps.
  logic [              1:0][             1:0] win_pair_at_r;
  logic [              1:0][WIN_ORD_BITS-1:0] win_pair_ord_r;
  logic [              1:0][    SEQ_BITS-1:0] win_pair_seq_r;
  logic [              1:0][    GAP_BITS-1:0] win_pair_gap_r;
  logic [              1:0][    SEQ_BITS-1:0] win_pair_chain_r;
  logic [              1:0][    SEQ_BITS-1:0] win_pair_read_seq_r;
  logic [              1:0][    GAP_BITS-1:0] win_pair_read_gap_r;
  logic [DISTANCE_BITS-1:0]                   win_pair_distance_r;
  logic                                       win_pair_carried_r;
  logic [              1:0][       LANES-1:0] win_pair_read;
  logic [              1:0][       LANES-1:0] win_pair_exit;
  logic [        LANES-1:0]                   win_pair_merge;
  logic                                       win_pair_read_ok;
  logic                                       win_pair_merge_ok;

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        win_pair_read[entry][lane] = (win_pair_at_r[entry] == AT_WFIFO) && read_valid[lane]
                                   && (read_ord[lane] == win_pair_ord_r[entry]);
        win_pair_exit[entry][lane] = (win_pair_at_r[entry] == AT_CHAIN) && exit_valid[lane]
                                   && (chain_out_r + SEQ_BITS'(lane) == win_pair_chain_r[entry]);
      end
    end

    // The second window follows the number before it on the read lanes and at
    // the result FIFO input
    win_pair_read_ok  = 1'b1;
    win_pair_merge_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      win_pair_merge[lane] = (win_pair_at_r[1] == AT_CHAIN) && merge_valid[lane]
                           && (merge_next_r + SEQ_BITS'(lane) == win_pair_chain_r[1]);
      if (win_pair_read[1][lane]) begin
        win_pair_read_ok = follows(
          (lane == 0) ? read_last_r : i_rd_seq[0],
          i_rd_seq[lane],
          i_rd_gap[lane],
          win_pair_distance_r
        );
      end
      if (win_pair_merge[lane]) begin
        win_pair_merge_ok = follows(
          (lane == 0) ? merge_last_r : merge_seq[0],
          merge_seq[lane],
          merge_gap[lane],
          win_pair_distance_r
        );
      end
    end
  end

  // ===========================================================================
  // Result FIFO keep, gap carry and the result pair
  // ===========================================================================
  // The distance of an entry at the result FIFO input is a free value within
  // the numbering rule there. The result pair is a kept result chosen freely
  // and any later kept result, or number -1 and a kept result after reset.
  logic [     GAP_BITS-1:0]                    res_carry_r;
  logic [DISTANCE_BITS-1:0]                    res_lost_r;
  logic [     SEQ_BITS-1:0]                    res_last_r;
  logic [ RES_ORD_BITS-1:0]                    res_kept_r;
  logic [ RES_ORD_BITS-1:0]                    res_taken_r;
  logic [    LANE_BITS-1:0]                    res_kept_count;
  logic [        LANES-1:0]                    res_keep;
  logic [        LANES-1:0][     GAP_BITS-1:0] res_gap;
  logic [        LANES-1:0][DISTANCE_BITS-1:0] res_distance;
  logic [     GAP_BITS-1:0]                    res_carry;
  logic [DISTANCE_BITS-1:0]                    res_lost;
  logic [     SEQ_BITS-1:0]                    res_last;
  logic [     SEQ_BITS-1:0]                    merge_last;
  logic                                        merge_ok;
  logic                                        res_ok;
  logic [              1:0]                    res_pair_phase_r;
  logic [DISTANCE_BITS-1:0]                    res_pair_span_r;
  logic                                        res_pair_next_r;
  logic [              1:0]                    res_pair_phase;
  logic [DISTANCE_BITS-1:0]                    res_pair_span;
  logic                                        res_pair_next;
  logic                                        res_pair_reset;
  logic                                        res_pair_first;
  logic                                        res_pair_second;
  logic                                        res_pair_first_lane;
  logic                                        res_pair_second_lane;
  logic [DISTANCE_BITS-1:0]                    res_pair_second_distance;
  logic                                        res_pair_second_next;

  assign res_kept_count = (i_res_drop > merge_count) ? '0 : merge_count - i_res_drop;

  always_comb begin
    res_carry = res_carry_r;
    res_lost = res_lost_r;
    res_last = res_last_r;
    merge_last = merge_last_r;
    merge_ok = 1'b1;
    res_ok = 1'b1;
    res_pair_reset           = i_rst_n && (res_pair_phase_r == PAIR_NONE) && i_pick_first
                             && i_pick_reset && !merge_any_r;
    res_pair_phase = res_pair_reset ? PAIR_FIRST : res_pair_phase_r;
    res_pair_span = res_pair_reset ? '0 : res_pair_span_r;
    res_pair_next = res_pair_reset || res_pair_next_r;
    res_pair_first = 1'b0;
    res_pair_second = 1'b0;
    res_pair_first_lane = 1'b0;
    res_pair_second_lane = 1'b0;
    res_pair_second_distance = '0;
    res_pair_second_next = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      res_keep[lane]     = merge_valid[lane] && (LANE_BITS'(lane) < res_kept_count);
      res_gap[lane]      = gap_sum(merge_gap[lane], res_carry, 2'd0);
      res_distance[lane] = distance_sum(res_lost, i_merge_distance[lane]);

      // Every entry, kept or dropped, adds to the span of the pair
      if (merge_valid[lane]) begin
        merge_ok = merge_ok &&
            follows(merge_last, merge_seq[lane], merge_gap[lane], i_merge_distance[lane]);
        merge_last = merge_seq[lane];
        if (res_pair_phase == PAIR_FIRST) begin
          res_pair_span = distance_sum(res_pair_span, i_merge_distance[lane]);
        end
      end

      if (res_keep[lane]) begin
        res_ok    = res_ok && follows(res_last, merge_seq[lane], res_gap[lane], res_distance[lane]);
        res_carry = '0;
        res_lost  = '0;
        res_last  = merge_seq[lane];

        // Pair choice
        if (res_pair_phase == PAIR_FIRST) begin
          if (i_pick_second && (i_pick_lane[0] == 1'(lane))) begin
            res_pair_second          = 1'b1;
            res_pair_second_lane     = 1'(lane);
            res_pair_second_distance = res_pair_span;
            res_pair_second_next     = res_pair_next;
            res_pair_phase           = PAIR_BOTH;
          end else begin
            res_pair_next = 1'b0;
          end
        end else if (i_rst_n && (res_pair_phase == PAIR_NONE) && i_pick_first && !i_pick_reset
                     && (i_pick_lane[0] == 1'(lane))) begin
          res_pair_first      = 1'b1;
          res_pair_first_lane = 1'(lane);
          res_pair_phase      = PAIR_FIRST;
          res_pair_span       = '0;
          res_pair_next       = 1'b1;
        end
      end else if (merge_valid[lane]) begin
        res_carry = gap_sum(res_carry, merge_gap[lane], 2'd1);
        res_lost  = res_distance[lane];
      end
    end
  end

  // ===========================================================================
  // Result port and the result pair on its way
  // ===========================================================================
  logic                                       reset_last_r;
  logic [    LANE_BITS-1:0]                   port_count;
  logic [ RES_ORD_BITS-1:0]                   res_pending;
  logic [ RES_ORD_BITS-1:0]                   res_flight;
  logic [              1:0][             1:0] res_pair_held_r;
  logic [              1:0][RES_ORD_BITS-1:0] res_pair_ord_r;
  logic [              1:0][    SEQ_BITS-1:0] res_pair_seq_r;
  logic [              1:0][    GAP_BITS-1:0] res_pair_gap_r;
  logic [DISTANCE_BITS-1:0]                   res_pair_distance_r;
  logic                                       res_pair_adjacent_r;
  logic                                       res_pair_carried_r;
  logic [     SEQ_BITS-1:0]                   res_pair_taken_seq_r;
  logic [              1:0][       LANES-1:0] res_pair_show;
  logic [              1:0][       LANES-1:0] res_pair_take;
  logic                                       port_second;
  logic                                       port_first_done;
  logic [     SEQ_BITS-1:0]                   port_first_seq;
  logic [     SEQ_BITS-1:0]                   port_second_seq;
  logic [     GAP_BITS-1:0]                   port_second_gap;

  assign port_count  = LANE_BITS'(i_res_valid[0]) + LANE_BITS'(i_res_valid[1]);
  assign res_pending = res_kept_r - res_taken_r;
  assign res_flight  = res_kept_r + RES_ORD_BITS'(res_kept_count) - res_taken_r;

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        res_pair_show[entry][lane] = (res_pair_held_r[entry] == HELD_FIFO) && i_res_valid[lane]
                                   && (res_taken_r + RES_ORD_BITS'(lane) == res_pair_ord_r[entry]);
        res_pair_take[entry][lane] = res_pair_show[entry][lane] && i_res_ready;
      end
    end

    // Second result taken, with the first taken before it or beside it
    port_second     = 1'b0;
    port_first_done = res_pair_held_r[0] == HELD_TAKEN;
    port_first_seq  = res_pair_take[0][0] ? i_res_seq[0] : res_pair_taken_seq_r;
    port_second_seq = '0;
    port_second_gap = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (res_pair_take[1][lane]) begin
        port_second     = 1'b1;
        port_second_seq = i_res_seq[lane];
        port_second_gap = i_res_gap[lane];
        port_first_done = port_first_done || ((lane == 1) && res_pair_take[0][0]);
      end
    end
  end

  // ===========================================================================
  // Stream state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    reset_last_r <= !i_rst_n;
    if (!i_rst_n) begin
      win_carry_r     <= '0;
      win_lost_r      <= '0;
      win_last_r      <= SEQ_BEFORE;
      win_any_r       <= 1'b0;
      read_last_r     <= SEQ_BEFORE;
      chain_in_r      <= '0;
      chain_out_r     <= '0;
      chain_turn_r    <= 1'b0;
      merge_turn_r    <= 1'b0;
      merge_next_r    <= '0;
      merge_last_r    <= SEQ_BEFORE;
      merge_any_r     <= 1'b0;
      res_carry_r     <= '0;
      res_lost_r      <= '0;
      res_last_r      <= SEQ_BEFORE;
      res_kept_r      <= '0;
      res_taken_r     <= '0;
    end else begin
      win_carry_r     <= win_carry;
      win_lost_r      <= win_lost;
      win_last_r      <= win_last;
      win_any_r       <= win_any_r || (win_keep != '0);
      if (read_valid[1]) begin
        read_last_r <= i_rd_seq[1];
      end else if (read_valid[0]) begin
        read_last_r <= i_rd_seq[0];
      end
      chain_in_r   <= chain_in_r + SEQ_BITS'(read_count);
      chain_out_r  <= chain_out_r + SEQ_BITS'(exit_count);
      chain_turn_r <= chain_turn_r ^ (exit_count == LANE_BITS'(1));
      merge_turn_r <= merge_turn_r ^ (merge_valid[0] ^ merge_valid[1]);
      merge_next_r <= merge_next_r + SEQ_BITS'(merge_count);
      merge_last_r <= merge_last;
      merge_any_r  <= merge_any_r || (merge_valid != '0);
      res_carry_r  <= res_carry;
      res_lost_r   <= res_lost;
      res_last_r   <= res_last;
      res_kept_r   <= res_kept_r + RES_ORD_BITS'(res_kept_count);
      res_taken_r  <= res_taken_r + (i_res_ready ? RES_ORD_BITS'(port_count) : '0);
    end
  end

  // ===========================================================================
  // Window pair state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_pair_phase_r <= PAIR_NONE;
      win_pair_at_r    <= {AT_NONE, AT_NONE};
    end else begin
      win_pair_phase_r <= win_pair_phase;
      if (win_pair_reset) begin
        win_pair_at_r[0]       <= AT_PAST;
        win_pair_ord_r[0]      <= '1;
        win_pair_seq_r[0]      <= SEQ_BEFORE;
        win_pair_gap_r[0]      <= '0;
        win_pair_chain_r[0]    <= '1;
        win_pair_read_seq_r[0] <= SEQ_BEFORE;
        win_pair_read_gap_r[0] <= '0;
      end
      if (win_pair_first) begin
        win_pair_at_r[0]  <= AT_WFIFO;
        win_pair_ord_r[0] <= wfifo_wr_ord_r + WIN_ORD_BITS'(win_pair_first_lane);
        win_pair_seq_r[0] <= i_wr_seq[win_pair_first_lane];
        win_pair_gap_r[0] <= win_gap[win_pair_first_lane];
      end
      if (win_pair_second) begin
        win_pair_at_r[1]    <= AT_WFIFO;
        win_pair_ord_r[1]   <= wfifo_wr_ord_r + WIN_ORD_BITS'(win_pair_second_lane);
        win_pair_seq_r[1]   <= i_wr_seq[win_pair_second_lane];
        win_pair_gap_r[1]   <= win_gap[win_pair_second_lane];
        win_pair_distance_r <= win_distance[win_pair_second_lane];
        win_pair_carried_r  <= win_gap[win_pair_second_lane] != i_wr_gap[win_pair_second_lane];
      end
      for (int entry = 0; entry < 2; entry++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (win_pair_read[entry][lane]) begin
            win_pair_at_r[entry]       <= AT_CHAIN;
            win_pair_chain_r[entry]    <= chain_in_r + SEQ_BITS'(lane);
            win_pair_read_seq_r[entry] <= i_rd_seq[lane];
            win_pair_read_gap_r[entry] <= i_rd_gap[lane];
          end
          if (win_pair_exit[entry][lane]) begin
            win_pair_at_r[entry] <= AT_PAST;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Result pair state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_pair_phase_r <= PAIR_NONE;
      res_pair_held_r  <= {HELD_NONE, HELD_NONE};
      res_pair_span_r  <= '0;
      res_pair_next_r  <= 1'b0;
    end else begin
      res_pair_phase_r <= res_pair_phase;
      res_pair_span_r  <= res_pair_span;
      res_pair_next_r  <= res_pair_next;
      if (res_pair_reset) begin
        res_pair_held_r[0]   <= HELD_TAKEN;
        res_pair_ord_r[0]    <= '1;
        res_pair_seq_r[0]    <= SEQ_BEFORE;
        res_pair_gap_r[0]    <= '0;
        res_pair_taken_seq_r <= SEQ_BEFORE;
      end
      if (res_pair_first) begin
        res_pair_held_r[0] <= HELD_FIFO;
        res_pair_ord_r[0]  <= res_kept_r + RES_ORD_BITS'(res_pair_first_lane);
        res_pair_seq_r[0]  <= merge_seq[res_pair_first_lane];
        res_pair_gap_r[0]  <= res_gap[res_pair_first_lane];
      end
      if (res_pair_second) begin
        res_pair_held_r[1]  <= HELD_FIFO;
        res_pair_ord_r[1]   <= res_kept_r + RES_ORD_BITS'(res_pair_second_lane);
        res_pair_seq_r[1]   <= merge_seq[res_pair_second_lane];
        res_pair_gap_r[1]   <= res_gap[res_pair_second_lane];
        res_pair_distance_r <= res_pair_second_distance;
        res_pair_adjacent_r <= res_pair_second_next;
        res_pair_carried_r  <= res_gap[res_pair_second_lane] != merge_gap[res_pair_second_lane];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (res_pair_take[0][lane]) begin
          res_pair_held_r[0]   <= HELD_TAKEN;
          res_pair_taken_seq_r <= i_res_seq[lane];
        end
        if (res_pair_take[1][lane]) begin
          res_pair_held_r[1] <= HELD_TAKEN;
        end
      end
    end
  end

  // ===========================================================================
  // Followed entries as the links deliver them
  // ===========================================================================
  logic read_data_ok;
  logic exit_data_ok;
  logic port_data_ok;

  always_comb begin
    read_data_ok = 1'b1;
    exit_data_ok = 1'b1;
    port_data_ok = 1'b1;
    for (int entry = 0; entry < 2; entry++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (win_pair_read[entry][lane]) begin
          read_data_ok = read_data_ok && (i_rd_seq[lane] == win_pair_seq_r[entry])
                       && (i_rd_gap[lane] == win_pair_gap_r[entry]);
        end
        if (win_pair_exit[entry][lane]) begin
          exit_data_ok = exit_data_ok && (exit_seq[lane] == win_pair_read_seq_r[entry])
                       && (exit_gap[lane] == win_pair_read_gap_r[entry]);
        end
        if (res_pair_show[entry][lane]) begin
          port_data_ok = port_data_ok && (i_res_seq[lane] == res_pair_seq_r[entry])
                       && (i_res_gap[lane] == res_pair_gap_r[entry]);
        end
      end
    end
  end

  // ===========================================================================
  // Checks at the result port
  // ===========================================================================
  logic port_order_ok;
  logic port_unique_ok;
  logic port_gap_ok;

  always_comb begin
    port_order_ok = port_first_done && (res_pair_distance_r != '0)
                  && ((res_pair_distance_r == DISTANCE_WRAP)
                      || (port_second_seq == port_first_seq + res_pair_distance_r[SEQ_BITS-1:0]));
    port_unique_ok = (port_second_seq != port_first_seq) || (res_pair_distance_r == DISTANCE_WRAP);
    port_gap_ok = !res_pair_adjacent_r ||
        follows(port_first_seq, port_second_seq, port_second_gap, res_pair_distance_r);
  end

  // ===========================================================================
  // Bookkeeping named for the checks
  // ===========================================================================
  logic wfifo_state_ok;
  logic win_state_ok;
  logic win_empty_ok;
  logic res_state_ok;
  logic res_empty_ok;
  logic win_pair_way_ok;
  logic win_pair_order_ok;
  logic res_pair_way_ok;
  logic res_pair_order_ok;

  // Window FIFO and receive
  always_comb begin
    wfifo_state_ok = (wfifo_count_r <= COUNT_BITS'(WFIFO_DEPTH))
                   && (wfifo_pop_r <= COUNT_BITS'(LANES))
                   && (wfifo_wr_ord_r - wfifo_pop_ord_r == WIN_ORD_BITS'(wfifo_count_r))
                   && (wfifo_pop_ord_r - wfifo_rd_ord_r == WIN_ORD_BITS'(wfifo_pop_r));

    win_state_ok = (win_lost_r <= DISTANCE_WRAP) && (win_carry_r == gap_of(win_lost_r)) &&
        ((win_lost_r == DISTANCE_WRAP) || (rx_last_r == win_last_r + win_lost_r[SEQ_BITS-1:0]));

    win_empty_ok = (wfifo_wr_ord_r == '0) && (wfifo_pop_ord_r == '0) && (wfifo_rd_ord_r == '0)
                 && (wfifo_count_r == '0) && (wfifo_pop_r == '0)
                 && (win_last_r == SEQ_BEFORE) && (win_lost_r == '0)
                 && (read_last_r == SEQ_BEFORE) && (chain_in_r == '0) && (chain_out_r == '0)
                 && !chain_turn_r && !merge_any_r;
  end

  // Result FIFO
  always_comb begin
    res_state_ok = (res_lost_r <= DISTANCE_WRAP) && (res_carry_r == gap_of(res_lost_r)) && (
        (res_lost_r == DISTANCE_WRAP) || (merge_last_r == res_last_r + res_lost_r[SEQ_BITS-1:0])) &&
        (res_pending <= RES_ORD_BITS'(RES_LIMIT));

    res_empty_ok = (res_lost_r == '0) && (res_kept_r == '0) && (res_taken_r == '0)
                 && (res_last_r == SEQ_BEFORE) && (merge_last_r == SEQ_BEFORE);
  end

  // Window pair, each window in flight where its place says
  always_comb begin
    win_pair_way_ok = 1'b1;
    for (int entry = 0; entry < 2; entry++) begin
      if (win_pair_at_r[entry] == AT_WFIFO) begin
        win_pair_way_ok = win_pair_way_ok
                        && ((win_pair_ord_r[entry] - wfifo_rd_ord_r)
                            < (wfifo_wr_ord_r - wfifo_rd_ord_r));
      end
      if (win_pair_at_r[entry] == AT_CHAIN) begin
        win_pair_way_ok = win_pair_way_ok
                        && (win_pair_chain_r[entry] - chain_out_r < chain_in_r - chain_out_r)
                        && (win_pair_read_seq_r[entry] == win_pair_seq_r[entry])
                        && (win_pair_read_gap_r[entry] == win_pair_gap_r[entry]);
      end
    end
  end

  // Window pair, the second right behind the first
  always_comb begin
    win_pair_order_ok = 1'b1;
    case (win_pair_phase_r)
      PAIR_NONE: begin
        win_pair_order_ok = win_pair_at_r == {AT_NONE, AT_NONE};
      end
      PAIR_FIRST: begin
        win_pair_order_ok = (win_pair_at_r[1] == AT_NONE) && (win_pair_at_r[0] != AT_NONE)
                          && (win_last_r == win_pair_seq_r[0])
                          && (wfifo_wr_ord_r == win_pair_ord_r[0] + 1'b1);
      end
      PAIR_BOTH: begin
        win_pair_order_ok = (win_pair_at_r[0] != AT_NONE) && (win_pair_at_r[1] != AT_NONE)
                          && (win_pair_ord_r[1] == win_pair_ord_r[0] + 1'b1)
                          && follows(win_pair_seq_r[0], win_pair_seq_r[1], win_pair_gap_r[1],
                                     win_pair_distance_r);
        if (win_pair_at_r[1] == AT_CHAIN) begin
          win_pair_order_ok = win_pair_order_ok && (win_pair_at_r[0] != AT_WFIFO)
                            && (win_pair_chain_r[1] == win_pair_chain_r[0] + 1'b1);
          if (win_pair_at_r[0] == AT_PAST) begin
            win_pair_order_ok = win_pair_order_ok && (chain_out_r == win_pair_chain_r[1])
                              && (merge_last_r == win_pair_seq_r[0]);
          end
        end
        if (win_pair_at_r[1] == AT_PAST) begin
          win_pair_order_ok = win_pair_order_ok && (win_pair_at_r[0] == AT_PAST);
        end
      end
      default: begin
        win_pair_order_ok = 1'b0;
      end
    endcase

    // Until the second window is read, the first is the last window read or
    // still in the FIFO
    if ((win_pair_phase_r != PAIR_NONE)
        && ((win_pair_at_r[1] == AT_NONE) || (win_pair_at_r[1] == AT_WFIFO))) begin
      if (win_pair_at_r[0] != AT_WFIFO) begin
        win_pair_order_ok = win_pair_order_ok && (wfifo_rd_ord_r == win_pair_ord_r[0] + 1'b1)
                          && (read_last_r == win_pair_seq_r[0]);
      end
      if (win_pair_at_r[0] == AT_CHAIN) begin
        win_pair_order_ok = win_pair_order_ok && (chain_in_r == win_pair_chain_r[0] + 1'b1);
      end
      if (win_pair_at_r[0] == AT_PAST) begin
        win_pair_order_ok = win_pair_order_ok && (chain_in_r == win_pair_chain_r[0] + 1'b1)
                          && (chain_out_r == chain_in_r) && (merge_last_r == win_pair_seq_r[0]);
      end
    end
  end

  // Result pair, each result in flight where its place says
  always_comb begin
    res_pair_way_ok = 1'b1;
    for (int entry = 0; entry < 2; entry++) begin
      if (res_pair_held_r[entry] == HELD_FIFO) begin
        res_pair_way_ok = res_pair_way_ok
                        && (res_pair_ord_r[entry] - res_taken_r < res_kept_r - res_taken_r);
      end
    end
    if (res_pair_held_r[0] == HELD_TAKEN) begin
      res_pair_way_ok = res_pair_way_ok && (res_pair_taken_seq_r == res_pair_seq_r[0]);
    end
  end

  // Result pair, the span since the first result
  always_comb begin
    res_pair_order_ok = 1'b1;
    case (res_pair_phase_r)
      PAIR_NONE: begin
        res_pair_order_ok = res_pair_held_r == {HELD_NONE, HELD_NONE};
      end
      PAIR_FIRST: begin
        res_pair_order_ok = (res_pair_held_r[1] == HELD_NONE)
                          && ((res_pair_held_r[0] == HELD_FIFO)
                              || (res_pair_held_r[0] == HELD_TAKEN))
                          && (res_pair_span_r <= DISTANCE_WRAP)
                          && ((res_pair_span_r == DISTANCE_WRAP)
                              || (merge_last_r == res_pair_seq_r[0]
                                                  + res_pair_span_r[SEQ_BITS-1:0]));
        if (res_pair_next_r) begin
          res_pair_order_ok = res_pair_order_ok && (res_last_r == res_pair_seq_r[0])
                            && (res_lost_r == res_pair_span_r)
                            && (res_kept_r == res_pair_ord_r[0] + 1'b1);
        end
      end
      PAIR_BOTH: begin
        res_pair_order_ok = ((res_pair_held_r[0] == HELD_FIFO)
                             || (res_pair_held_r[0] == HELD_TAKEN))
                          && ((res_pair_held_r[1] == HELD_FIFO)
                              || (res_pair_held_r[1] == HELD_TAKEN))
                          && ((res_pair_held_r[1] != HELD_TAKEN)
                              || (res_pair_held_r[0] == HELD_TAKEN))
                          && (res_pair_distance_r != '0)
                          && (res_pair_distance_r <= DISTANCE_WRAP)
                          && ((res_pair_distance_r == DISTANCE_WRAP)
                              || (res_pair_seq_r[1] == res_pair_seq_r[0]
                                                       + res_pair_distance_r[SEQ_BITS-1:0]));
        if ((res_pair_held_r[0] == HELD_FIFO) && (res_pair_held_r[1] == HELD_FIFO)) begin
          res_pair_order_ok = res_pair_order_ok
                            && (res_pair_ord_r[0] - res_taken_r < res_pair_ord_r[1] - res_taken_r);
        end
        if (res_pair_adjacent_r) begin
          res_pair_order_ok = res_pair_order_ok
                            && (res_pair_ord_r[1] == res_pair_ord_r[0] + 1'b1)
                            && follows(res_pair_seq_r[0], res_pair_seq_r[1], res_pair_gap_r[1],
                                       res_pair_distance_r);
        end
      end
      default: begin
        res_pair_order_ok = 1'b0;
      end
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The gap carry of the result FIFO sums the gap of every dropped entry, so
  // it needs the numbering rule at its input for every entry, while the links
  // before it give that rule for the window pair only. The rule is assumed
  // for every entry until a window pair is chosen and asserted for the pair
  // after that, so a first entry that breaks it is always found by a pair.
  logic merge_trusted;
  logic port_live;

  assign merge_trusted = win_pair_phase_r == PAIR_NONE;

  logic init_r;

  fv_nwl_reset_first u_reset_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_init (init_r)
  );

`ifdef FORMAL
  assign port_live = !init_r && !reset_last_r;

  // Receive numbering, as stamp proves it
  f_rx_numbering :
  assume property (@(posedge i_clk) !i_rst_n || rx_ok);

  // Window FIFO read lanes, as wfifo proves them
  f_read_data :
  assume property (@(posedge i_clk) !i_rst_n || read_data_ok);

  // Exit of the last step, as chain proves it. The contexts in flight are
  // bounded by the count of each bank that back proves.
  f_exit_pair :
  assume property (@(posedge i_clk) !i_rst_n || !exit_valid[1] || exit_valid[0]);

  f_exit_arrived :
  assume property (@(posedge i_clk) !i_rst_n
                   || (SEQ_BITS'(exit_count) <= chain_in_r - chain_out_r));

  f_chain_flight :
  assume property (@(posedge i_clk) !i_rst_n
                   || (chain_in_r - chain_out_r <= SEQ_BITS'(CHAIN_LIMIT)));

  f_exit_data :
  assume property (@(posedge i_clk) !i_rst_n || exit_data_ok);

  // Result FIFO input, as the window pair asserts it
  f_merge_numbering :
  assume property (@(posedge i_clk) !i_rst_n || !merge_trusted || merge_ok);

  // Result FIFO and result port, as out proves them
  f_res_drop_range :
  assume property (@(posedge i_clk) !i_rst_n || (i_res_drop <= merge_count));

  f_res_flight :
  assume property (@(posedge i_clk) !i_rst_n || (res_flight <= RES_ORD_BITS'(RES_LIMIT)));

  f_res_lane_order :
  assume property (@(posedge i_clk) init_r || !i_res_valid[1] || i_res_valid[0]);

  f_res_shown :
  assume property (@(posedge i_clk) init_r || (RES_ORD_BITS'(port_count) <= res_pending));

  f_res_reset_low :
  assume property (@(posedge i_clk) init_r || !reset_last_r || (i_res_valid == '0));

  f_port_data :
  assume property (@(posedge i_clk) !port_live || port_data_ok);

  // Result port: order, no number twice before it wraps, and the gap rule.
  // The pair shown in the first reset cycle can be taken, so that cycle is
  // checked too. Later reset cycles show no result.
  f_port_order :
  assert property (@(posedge i_clk) init_r || !merge_trusted || !port_second || port_order_ok);

  f_port_unique :
  assert property (@(posedge i_clk) init_r || !merge_trusted || !port_second || port_unique_ok);

  f_port_gap :
  assert property (@(posedge i_clk) init_r || !merge_trusted || !port_second || port_gap_ok);

  // Interfaces on the way
  f_win_keep :
  assert property (@(posedge i_clk) !i_rst_n || win_ok);

  f_win_pair_read :
  assert property (@(posedge i_clk) !i_rst_n || win_pair_read_ok);

  f_win_pair_merge :
  assert property (@(posedge i_clk) !i_rst_n || win_pair_merge_ok);

  f_merge_pair :
  assert property (@(posedge i_clk) !i_rst_n || !merge_valid[1] || merge_valid[0]);

  f_merge_turn :
  assert property (@(posedge i_clk) !i_rst_n || ((merge_turn_r == chain_turn_r)
                   && (merge_next_r == chain_out_r)));

  f_res_keep :
  assert property (@(posedge i_clk) !i_rst_n || !merge_trusted || res_ok);

  // Bookkeeping that makes the checks inductive
  f_wfifo_state :
  assert property (@(posedge i_clk) init_r || wfifo_state_ok);

  f_win_state :
  assert property (@(posedge i_clk) init_r || (win_state_ok && (win_any_r || win_empty_ok)));

  f_win_pair_state :
  assert property (@(posedge i_clk) init_r || (win_pair_way_ok && win_pair_order_ok));

  f_res_state :
  assert property (@(posedge i_clk) init_r || !merge_trusted
                   || (res_state_ok && (merge_any_r || res_empty_ok)));

  f_res_pair_state :
  assert property (@(posedge i_clk) init_r || !merge_trusted
                   || (res_pair_way_ok && res_pair_order_ok));

  // Reach
  c_rx_gap :
  cover property (@(posedge i_clk) i_rst_n && win_pair_second
                  && (i_wr_gap[win_pair_second_lane] != '0));

  c_win_carry :
  cover property (@(posedge i_clk) i_rst_n && win_keep[0] && (win_gap[0] != i_wr_gap[0]));

  c_win_saturated :
  cover property (@(posedge i_clk) i_rst_n && win_keep[0] && (win_gap[0] == GAP_MAX)
                  && (i_wr_gap[0] != GAP_MAX));

  c_win_pair_merge :
  cover property (@(posedge i_clk) i_rst_n && win_pair_merge[1] && (win_pair_gap_r[1] != '0));

  c_merge_drop :
  cover property (@(posedge i_clk) i_rst_n && merge_trusted && (merge_valid == 2'b11)
                  && merge_turn_r && (res_kept_count == LANE_BITS'(1)));

  c_port_carry :
  cover property (@(posedge i_clk) i_rst_n && merge_trusted && port_second && res_pair_adjacent_r
                  && res_pair_carried_r);

  c_port_saturated :
  cover property (@(posedge i_clk) i_rst_n && merge_trusted && port_second && res_pair_adjacent_r
                  && res_pair_carried_r && (port_second_gap == GAP_MAX));

  c_port_wrap :
  cover property (@(posedge i_clk) i_rst_n && merge_trusted && port_second
                  && (port_second_seq == port_first_seq));

  c_port_reset :
  cover property (@(posedge i_clk) port_live && !i_rst_n && merge_trusted && port_second
                  && res_pair_adjacent_r);
`else
  assign port_live = !init_r && !reset_last_r;

  // Link statements
  a_rx_numbering :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) rx_ok);

  a_read_data :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) read_data_ok);

  a_exit :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (!exit_valid[1] || exit_valid[0]) && (SEQ_BITS'(exit_count) <= chain_in_r - chain_out_r)
    && (chain_in_r - chain_out_r <= SEQ_BITS'(CHAIN_LIMIT)));

  a_exit_data :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) exit_data_ok);

  a_merge_numbering :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) merge_trusted |-> merge_ok);

  a_res :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_res_drop <= merge_count) && (res_flight <= RES_ORD_BITS'(RES_LIMIT)));

  a_res_port :
  assume property (@(posedge i_clk) init_r || ((!i_res_valid[1] || i_res_valid[0])
                   && (RES_ORD_BITS'(port_count) <= res_pending)));

  a_port_data :
  assume property (@(posedge i_clk) disable iff (!port_live) port_data_ok);

  // Result port, first reset cycle included
  a_port :
  assert property (@(posedge i_clk) init_r || !merge_trusted || !port_second
                   || (port_order_ok && port_unique_ok && port_gap_ok));

  // Interfaces on the way
  a_interfaces :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    win_ok && win_pair_read_ok && win_pair_merge_ok && (!merge_valid[1] || merge_valid[0])
    && (merge_turn_r == chain_turn_r) && (merge_next_r == chain_out_r)
    && (!merge_trusted || res_ok));

  // Bookkeeping
  a_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wfifo_state_ok && win_state_ok && (win_any_r || win_empty_ok) && win_pair_way_ok
    && win_pair_order_ok
    && (!merge_trusted || (res_state_ok && (merge_any_r || res_empty_ok) && res_pair_way_ok
                           && res_pair_order_ok)));

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_reach;
  assign unused_reach = ^{win_pair_carried_r, res_pair_carried_r};
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
