// =============================================================================
// nwl_rx.sv : Segment decode and window capture
// =============================================================================

module nwl_rx
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [SEG_COUNT-1:0]                 i_seg_valid,
    input logic [SEG_COUNT-1:0]                 i_seg_start,
    input logic [SEG_COUNT-1:0]                 i_seg_end,
    input logic [SEG_COUNT-1:0][EMPTY_BITS-1:0] i_seg_empty,
    input logic [SEG_COUNT-1:0]                 i_seg_error,
    input logic [SEG_COUNT-1:0][ PORT_BITS-1:0] i_seg_port,
    input logic [SEG_COUNT-1:0][  SEG_BITS-1:0] i_seg_data,

    input logic [EPOCH_BITS-1:0] i_epoch,
    input logic                  i_prog_ok,

    output logic     [1:0] o_win_valid,
    output nwl_win_t [1:0] o_win,

    output logic        [BANK_COUNT-1:0][2:0] o_inflight_inc,
    output logic        [BANK_COUNT-1:0][2:0] o_inflight_dec,
    output nwl_rx_evt_t                       o_evt,
    output logic        [  SEQ_BITS-1:0]      o_next_seq
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  // Window 0 is the one carried over from earlier beats, window 1 + r belongs
  // to start r of the beat
  localparam int WIN_COUNT = MAX_STARTS + 1;
  localparam int COUNT_BITS = $clog2(SEG_COUNT + 1);
  localparam int WIN_INDEX_BITS = $clog2(WIN_COUNT);
  localparam int FILL_BITS = $clog2(WIN_SEGS + 1);
  localparam int SLOT_BITS = $clog2(WIN_SEGS);
  localparam int AGE_BITS = $clog2(WAIT_LIMIT + 1);
  localparam int SEG_SHIFT = $clog2(SEG_BYTES);
  localparam int PEND_SLOTS = WIN_SEGS - 1;
  localparam int STROBE_BITS = 3;

  localparam nwl_rx_evt_t EVT_FULL = '1;
  localparam int STARTS_EVT_BITS = $bits(EVT_FULL.starts);
  localparam int OPEN_START_EVT_BITS = $bits(EVT_FULL.open_start);
  localparam int START_DROP_EVT_BITS = $bits(EVT_FULL.start_drop);
  localparam int ORPHAN_EVT_BITS = $bits(EVT_FULL.orphan);

  // ===========================================================================
  // Input register
  // ===========================================================================
  logic [ SEG_COUNT-1:0]                 beat_valid_r;
  logic [ SEG_COUNT-1:0]                 beat_start_r;
  logic [ SEG_COUNT-1:0]                 beat_end_r;
  logic [ SEG_COUNT-1:0][EMPTY_BITS-1:0] beat_empty_r;
  logic [ SEG_COUNT-1:0]                 beat_error_r;
  logic [ SEG_COUNT-1:0][ PORT_BITS-1:0] beat_port_r;
  logic [EPOCH_BITS-1:0]                 beat_epoch_r;
  logic                                  beat_prog_ok_r;

  // The bus is ignored in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= '0;
    end else begin
      beat_valid_r <= i_seg_valid;
    end
  end

  // Fields of an invalid segment are never used, so they are not loaded. The
  // segment data is registered in nwl_rx_capture.
  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      if (i_seg_valid[seg]) begin
        beat_start_r[seg] <= i_seg_start[seg];
        beat_end_r[seg]   <= i_seg_end[seg];
        beat_empty_r[seg] <= i_seg_empty[seg];
        beat_error_r[seg] <= i_seg_error[seg];
        beat_port_r[seg]  <= i_seg_port[seg];
      end
    end
  end

  // Stamps take the epoch and prog_ok of the start beat's own bus cycle, so a
  // CTRL write completing in that cycle is not yet seen by its packets
  always_ff @(posedge i_clk) begin
    if (i_seg_valid != '0) begin
      beat_epoch_r   <= i_epoch;
      beat_prog_ok_r <= i_prog_ok;
    end
  end

  // ===========================================================================
  // Decode state
  // ===========================================================================
  logic                                      open_r;
  logic                                      open_nxt;
  logic                                      pend_r;
  logic                                      pend_nxt;
  logic     [ FILL_BITS-1:0]                 pend_fill_r;
  logic     [ FILL_BITS-1:0]                 pend_fill_nxt;
  logic     [  AGE_BITS-1:0]                 pend_age_r;
  logic     [  AGE_BITS-1:0]                 pend_age_nxt;
  logic                                      pend_error_r;
  logic                                      pend_error_nxt;
  nwl_win_t                                  pend_stamp_r;
  nwl_win_t                                  pend_stamp_nxt;
  logic     [  SEQ_BITS-1:0]                 seq_r;
  logic     [  SEQ_BITS-1:0]                 seq_nxt;
  logic     [  GAP_BITS-1:0]                 gap_r;
  logic     [  GAP_BITS-1:0]                 gap_nxt;

  // ===========================================================================
  // Segment scan
  // ===========================================================================
  logic     [ SEG_COUNT-1:0]                 seg_start;
  logic     [ SEG_COUNT-1:0]                 seg_member;
  logic     [ SEG_COUNT-1:0]                 seg_orphan;
  logic     [ SEG_COUNT-1:0]                 seg_open_start;
  logic     [ SEG_COUNT-1:0][COUNT_BITS-1:0] seg_owner;
  logic     [COUNT_BITS-1:0]                 start_count;
  logic                                      open_after;

  // seg_owner counts the starts up to and including the segment, so it is the
  // window index of the packet the segment belongs to
  always_comb begin
    logic                  open;
    logic [COUNT_BITS-1:0] count;
    open  = open_r;
    count = '0;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      seg_start[seg]      = beat_valid_r[seg] & beat_start_r[seg];
      seg_open_start[seg] = seg_start[seg] & open;
      seg_member[seg]     = beat_valid_r[seg] & (beat_start_r[seg] | open);
      seg_orphan[seg]     = beat_valid_r[seg] & ~beat_start_r[seg] & ~open;
      count               = count + COUNT_BITS'(seg_start[seg]);
      seg_owner[seg]      = count;
      if (beat_valid_r[seg]) begin
        open = (beat_start_r[seg] | open) & ~beat_end_r[seg];
      end
    end
    start_count = count;
    open_after  = open;
  end

  // ===========================================================================
  // Window slots
  // ===========================================================================
  logic [WIN_COUNT-1:0]                                  win_capture;
  logic [WIN_COUNT-1:0][    WIN_SEGS-1:0][SEG_COUNT-1:0] win_src;
  logic [WIN_COUNT-1:0][   FILL_BITS-1:0]                win_fill;
  logic [WIN_COUNT-1:0]                                  win_ended;
  logic [WIN_COUNT-1:0]                                  win_long;
  logic [WIN_COUNT-1:0]                                  win_seg_error;
  logic [WIN_COUNT-1:0][WIN_LEN_BITS-1:0]                win_end_len;

  always_comb begin
    for (int win = 0; win < WIN_COUNT; win++) begin
      logic [FILL_BITS-1:0] fill;
      win_capture[win]   = (win == 0) ? pend_r : (start_count >= COUNT_BITS'(win));
      fill               = (win == 0) ? pend_fill_r : '0;
      win_src[win]       = '0;
      win_ended[win]     = 1'b0;
      win_long[win]      = 1'b0;
      win_seg_error[win] = 1'b0;
      win_end_len[win]   = '0;
      for (int seg = 0; seg < SEG_COUNT; seg++) begin
        if (win_capture[win] && seg_member[seg] && (seg_owner[seg] == COUNT_BITS'(win))
            && (fill < FILL_BITS'(WIN_SEGS))) begin
          win_src[win][fill[SLOT_BITS-1:0]][seg] = 1'b1;
          win_seg_error[win] = win_seg_error[win] | beat_error_r[seg];
          if (beat_end_r[seg]) begin
            win_ended[win] = 1'b1;
            win_end_len[win] = (WIN_LEN_BITS'(fill) << SEG_SHIFT) + WIN_LEN_BITS'(SEG_BYTES)
                               - WIN_LEN_BITS'(beat_empty_r[seg]);
          end else if (fill == FILL_BITS'(WIN_SEGS - 1)) begin
            win_long[win] = 1'b1;
          end
          fill = fill + FILL_BITS'(1);
        end
      end
      win_fill[win] = fill;
    end
  end

  // ===========================================================================
  // Window completion
  // ===========================================================================
  logic [WIN_COUNT-1:0] win_closed;
  logic [WIN_COUNT-1:0] win_full;
  logic [WIN_COUNT-1:0] win_cut;
  logic [WIN_COUNT-1:0] win_done;
  logic                 pend_expired;
  logic                 timeout;

  always_comb begin
    pend_expired = pend_r & (pend_age_r == AGE_BITS'(WAIT_LIMIT));
    for (int win = 0; win < WIN_COUNT; win++) begin
      win_closed[win] = (start_count > COUNT_BITS'(win));
      win_full[win] = (win_fill[win] == FILL_BITS'(WIN_SEGS));
      win_cut[win]    = win_capture[win] & ~win_ended[win] & ~win_full[win]
                        & (win_closed[win] | ((win == 0) & pend_expired));
      win_done[win] = win_capture[win] & (win_ended[win] | win_full[win] | win_cut[win]);
    end
    timeout = win_cut[0] & ~win_closed[0];
  end

  // ===========================================================================
  // Window stamps
  // ===========================================================================
  nwl_win_t [WIN_COUNT-1:0] win_stamp;

  always_comb begin
    win_stamp[0] = pend_stamp_r;
    for (int win = 1; win < WIN_COUNT; win++) begin
      win_stamp[win]         = '0;
      win_stamp[win].seq     = seq_r + SEQ_BITS'(win - 1);
      win_stamp[win].epoch   = beat_epoch_r;
      win_stamp[win].prog_ok = beat_prog_ok_r;
      win_stamp[win].gap     = (win == 1) ? gap_r : '0;
      for (int seg = 0; seg < SEG_COUNT; seg++) begin
        if (seg_start[seg] && (seg_owner[seg] == COUNT_BITS'(win))) begin
          win_stamp[win].port = beat_port_r[seg];
        end
      end
    end

    for (int win = 0; win < WIN_COUNT; win++) begin
      if (win_ended[win]) begin
        win_stamp[win].len = win_end_len[win];
      end else if (win_full[win]) begin
        win_stamp[win].len = WIN_LEN_BITS'(WIN_BYTES);
      end else begin
        win_stamp[win].len = WIN_LEN_BITS'(win_fill[win]) << SEG_SHIFT;
      end
      win_stamp[win].long_pkt = win_long[win];
      win_stamp[win].rx_error = win_seg_error[win] | win_cut[win] | ((win == 0) & pend_error_r);
    end
  end

  // ===========================================================================
  // Write lanes
  // ===========================================================================
  logic                                                   lane_shift;
  logic     [MAX_STARTS-1:0]                              lane_valid;
  nwl_win_t [MAX_STARTS-1:0]                              lane_stamp;
  logic     [MAX_STARTS-1:0][WIN_SEGS-1:0][SEG_COUNT-1:0] lane_src;
  logic     [PEND_SLOTS-1:0]                              lane_pend_use;
  logic                                                   surplus;

  // Every window but the last of a beat is closed by the next start, so the
  // windows done form a run from window 0 or window 1. The fifth one is only
  // possible with window 0, and it is the youngest, so it is dropped.
  always_comb begin
    lane_shift = ~win_done[0];
    for (int lane = 0; lane < MAX_STARTS; lane++) begin
      lane_valid[lane] = win_done[lane+int'(lane_shift)];
      lane_stamp[lane] = win_stamp[lane+int'(lane_shift)];
      lane_src[lane]   = win_src[lane+int'(lane_shift)];
    end
    for (int slot = 0; slot < PEND_SLOTS; slot++) begin
      lane_pend_use[slot] = win_done[0] & (pend_fill_r > FILL_BITS'(slot));
    end
    surplus = win_done[0] & win_done[MAX_STARTS];
  end

  // ===========================================================================
  // Pending window and counters
  // ===========================================================================
  logic [    PEND_SLOTS-1:0][SEG_COUNT-1:0] pend_load;
  logic [    COUNT_BITS-1:0]                stamped_count;
  logic [    COUNT_BITS-1:0]                start_drop_count;
  logic [WIN_INDEX_BITS-1:0]                last_win;

  always_comb begin
    stamped_count = (start_count > COUNT_BITS'(MAX_STARTS)) ? COUNT_BITS'(MAX_STARTS) : start_count;
    start_drop_count = start_count - stamped_count + COUNT_BITS'(surplus);
    last_win = WIN_INDEX_BITS'(stamped_count);
    open_nxt = open_after;
    seq_nxt = seq_r + SEQ_BITS'(start_count);

    pend_nxt = 1'b0;
    pend_fill_nxt = pend_fill_r;
    pend_age_nxt = pend_age_r;
    pend_error_nxt = pend_error_r;
    pend_stamp_nxt = pend_stamp_r;
    pend_load = '0;
    gap_nxt = gap_r;

    if (start_count == '0) begin
      pend_nxt       = pend_r & ~win_done[0];
      pend_fill_nxt  = win_fill[0];
      pend_age_nxt   = pend_age_r + AGE_BITS'(1);
      pend_error_nxt = pend_error_r | win_seg_error[0];
      for (int slot = 0; slot < PEND_SLOTS; slot++) begin
        pend_load[slot] = win_src[0][slot];
      end
    end else begin
      // Drops after the last start kept
      gap_nxt = GAP_BITS'(start_drop_count);
      if (start_count <= COUNT_BITS'(MAX_STARTS)) begin
        pend_nxt       = ~win_done[last_win];
        pend_fill_nxt  = win_fill[last_win];
        pend_age_nxt   = AGE_BITS'(1);
        pend_error_nxt = win_seg_error[last_win];
        pend_stamp_nxt = win_stamp[last_win];
        for (int slot = 0; slot < PEND_SLOTS; slot++) begin
          pend_load[slot] = win_src[last_win][slot];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      pend_r      <= 1'b0;
      pend_fill_r <= '0;
      pend_age_r  <= '0;
      seq_r       <= '0;
      gap_r       <= '0;
    end else begin
      open_r      <= open_nxt;
      pend_r      <= pend_nxt;
      pend_fill_r <= pend_fill_nxt;
      pend_age_r  <= pend_age_nxt;
      seq_r       <= seq_nxt;
      gap_r       <= gap_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_error_r <= pend_error_nxt;
    pend_stamp_r <= pend_stamp_nxt;
  end

  // ===========================================================================
  // Decode events
  // ===========================================================================
  nwl_rx_evt_t                                   decode_evt;
  logic        [BANK_COUNT-1:0][STROBE_BITS-1:0] decode_inc;
  logic        [BANK_COUNT-1:0][STROBE_BITS-1:0] decode_dec;

  // Fifth and later starts are numbered but never stamped, so they never enter
  // the in-flight count. The surplus window was stamped in this beat, so its
  // bank is the current one.
  always_comb begin
    logic [COUNT_BITS-1:0] open_starts;
    open_starts = '0;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      open_starts = open_starts + COUNT_BITS'(seg_open_start[seg]);
    end

    decode_evt              = '0;
    decode_evt.starts       = STARTS_EVT_BITS'(start_count);
    decode_evt.open_start   = OPEN_START_EVT_BITS'(open_starts);
    decode_evt.start_drop   = START_DROP_EVT_BITS'(start_drop_count);
    decode_evt.wait_timeout = timeout;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      decode_evt.orphan = decode_evt.orphan + ORPHAN_EVT_BITS'(seg_orphan[seg]);
    end

    decode_inc                  = '0;
    decode_dec                  = '0;
    decode_inc[beat_epoch_r[0]] = STROBE_BITS'(stamped_count);
    decode_dec[beat_epoch_r[0]] = STROBE_BITS'(surplus);
  end

  // ===========================================================================
  // Capture register
  // ===========================================================================
  logic        [MAX_STARTS-1:0]                  cap_valid_r;
  nwl_win_t    [MAX_STARTS-1:0]                  cap_stamp_r;
  nwl_rx_evt_t                                   cap_evt_r;
  logic        [BANK_COUNT-1:0][STROBE_BITS-1:0] cap_inc_r;
  logic        [BANK_COUNT-1:0][STROBE_BITS-1:0] cap_dec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= '0;
      cap_evt_r   <= '0;
      cap_inc_r   <= '0;
      cap_dec_r   <= '0;
    end else begin
      cap_valid_r <= lane_valid;
      cap_evt_r   <= decode_evt;
      cap_inc_r   <= decode_inc;
      cap_dec_r   <= decode_dec;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_STARTS; lane++) begin
      if (lane_valid[lane]) begin
        cap_stamp_r[lane] <= lane_stamp[lane];
      end
    end
  end

  // ===========================================================================
  // Window data
  // ===========================================================================
  logic     [MAX_STARTS-1:0][WIN_LEN_BITS-1:0] lane_len;
  logic     [PEND_SLOTS-1:0][   SEG_COUNT-1:0] lane_pend_load;
  logic     [MAX_STARTS-1:0][    WIN_BITS-1:0] capture_data;
  logic     [MAX_STARTS-1:0]                   wr_valid;
  nwl_win_t [MAX_STARTS-1:0]                   wr_win;

  always_comb begin
    for (int lane = 0; lane < MAX_STARTS; lane++) begin
      lane_len[lane] = lane_stamp[lane].len;
    end
    lane_pend_load = pend_nxt ? pend_load : '0;
  end

  nwl_rx_capture u_capture (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_seg_valid (i_seg_valid),
      .i_seg_data  (i_seg_data),
      .i_lane_valid(lane_valid),
      .i_lane_len  (lane_len),
      .i_lane_src  (lane_src),
      .i_pend_use  (lane_pend_use),
      .i_pend_load (lane_pend_load),
      .o_data      (capture_data)
  );

  always_comb begin
    wr_valid = cap_valid_r;
    for (int lane = 0; lane < MAX_STARTS; lane++) begin
      wr_win[lane]      = cap_stamp_r[lane];
      wr_win[lane].data = capture_data[lane];
    end
  end

  // ===========================================================================
  // Window FIFO
  // ===========================================================================
  logic [           2:0]      fifo_drop_count;
  logic [BANK_COUNT-1:0][2:0] fifo_drop_dec;

  nwl_wfifo u_wfifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (wr_valid),
      .i_wr_win    (wr_win),
      .o_rd_valid  (o_win_valid),
      .o_rd_win    (o_win),
      .o_drop_count(fifo_drop_count),
      .o_drop_dec  (fifo_drop_dec)
  );

  // ===========================================================================
  // Event outputs
  // ===========================================================================
  // The window FIFO registers its drops, so they arrive in the cycle in which
  // evt_r holds the decode events of the same beat, and are added at the
  // ports. o_inflight_dec therefore has a 3-bit adder behind its flops.
  nwl_rx_evt_t                                   evt_r;
  logic        [BANK_COUNT-1:0][STROBE_BITS-1:0] inflight_inc_r;
  logic        [BANK_COUNT-1:0][STROBE_BITS-1:0] surplus_dec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r          <= '0;
      inflight_inc_r <= '0;
      surplus_dec_r  <= '0;
    end else begin
      evt_r          <= cap_evt_r;
      inflight_inc_r <= cap_inc_r;
      surplus_dec_r  <= cap_dec_r;
    end
  end

  always_comb begin
    o_evt           = evt_r;
    o_evt.fifo_drop = fifo_drop_count;
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      o_inflight_dec[bank] = surplus_dec_r[bank] + fifo_drop_dec[bank];
    end
  end

  assign o_inflight_inc = inflight_inc_r;
  assign o_next_seq     = seq_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_pend_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r |-> open_r);

  a_pend_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_r |-> ((pend_fill_r != '0) && (pend_fill_r < FILL_BITS'(WIN_SEGS))));

  a_pend_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_r |-> ((pend_age_r != '0) && (pend_age_r <= AGE_BITS'(WAIT_LIMIT))));

  a_pend_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_expired |-> win_done[0]);

  a_lane_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((lane_valid + 1'b1) & lane_valid) == '0);

  a_surplus_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) surplus |-> (lane_valid == '1));

  a_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid_r[0] |-> ((cap_stamp_r[0].len != '0)
                        && (cap_stamp_r[0].len <= WIN_LEN_BITS'(WIN_BYTES))));

  a_long_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cap_valid_r[0] && cap_stamp_r[0].long_pkt)
    |-> (cap_stamp_r[0].len == WIN_LEN_BITS'(WIN_BYTES)));

  a_gap_small :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_r <= GAP_BITS'(SEG_COUNT));

  a_win_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_valid[1] |-> o_win_valid[0]);
`endif

endmodule
