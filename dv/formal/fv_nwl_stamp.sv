// =============================================================================
// fv_nwl_stamp.sv : Formal harness for sequence numbers and epoch stamps
// =============================================================================

module fv_nwl_stamp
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
    input logic [EPOCH_BITS-1:0]                i_epoch,
    input logic                                 i_prog_ok,
    input logic [  SEQ_BITS-1:0]                i_track
);

  localparam int LANE_COUNT = MAX_STARTS;
  localparam int COUNT_BITS = $clog2(SEG_COUNT + 1);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  // The window FIFO is cut off, so the checks apply to the windows written
  // into it. Its own proof covers what happens behind the write lanes.
  logic        [           1:0]      win_valid;
  nwl_win_t    [           1:0]      win;
  logic        [BANK_COUNT-1:0][2:0] inflight_inc;
  logic        [BANK_COUNT-1:0][2:0] inflight_dec;
  nwl_rx_evt_t                       evt;
  logic        [  SEQ_BITS-1:0]      next_seq;

  nwl_rx u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_seg_valid   (i_seg_valid),
      .i_seg_start   (i_seg_start),
      .i_seg_end     (i_seg_end),
      .i_seg_empty   (i_seg_empty),
      .i_seg_error   (i_seg_error),
      .i_seg_port    (i_seg_port),
      .i_seg_data    (i_seg_data),
      .i_epoch       (i_epoch),
      .i_prog_ok     (i_prog_ok),
      .o_win_valid   (win_valid),
      .o_win         (win),
      .o_inflight_inc(inflight_inc),
      .o_inflight_dec(inflight_dec),
      .o_evt         (evt),
      .o_next_seq    (next_seq)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{win_valid, win, inflight_inc, inflight_dec, evt, next_seq};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Design state named for the checks
  // ===========================================================================
  // Only the stamps of the windows are checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [ LANE_COUNT-1:0] wr_valid;
  nwl_win_t [ LANE_COUNT-1:0] wr_win;
  logic                       pend;
  nwl_win_t                   pend_stamp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [   SEQ_BITS-1:0] seq;
  logic     [   GAP_BITS-1:0] gap;
  logic                       beat_any;
  logic     [ EPOCH_BITS-1:0] beat_epoch;
  logic     [ COUNT_BITS-1:0] stamped;

  assign wr_valid   = u_rx.wr_valid;
  assign wr_win     = u_rx.wr_win;
  assign pend       = u_rx.pend_r;
  assign pend_stamp = u_rx.pend_stamp_r;
  assign seq        = u_rx.seq_r;
  assign gap        = u_rx.gap_r;
  assign beat_any   = u_rx.beat_valid_r != '0;
  assign beat_epoch = u_rx.beat_epoch_r;
  assign stamped    = u_rx.stamped_count;

  // ===========================================================================
  // Numbering rule on the write lanes
  // ===========================================================================
  // Every window written follows the one before it by one plus its gap, the
  // first after reset follows -1.
  function automatic logic follows(input logic [SEQ_BITS-1:0] prev_seq,
                                   input logic [SEQ_BITS-1:0] next_seq_value,
                                   input logic [GAP_BITS-1:0] next_gap);
    return next_seq_value == prev_seq + SEQ_BITS'(1) + SEQ_BITS'(next_gap);
  endfunction

  logic [SEQ_BITS-1:0] last_wr_r;
  logic [SEQ_BITS-1:0] front;
  logic                lanes_ok;

  always_comb begin
    front    = last_wr_r;
    lanes_ok = ((wr_valid + 1'b1) & wr_valid) == '0;
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      if (wr_valid[lane]) begin
        lanes_ok = lanes_ok && follows(front, wr_win[lane].seq, wr_win[lane].gap);
        front    = wr_win[lane].seq;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_wr_r <= '1;
    end else begin
      last_wr_r <= front;
    end
  end

  // ===========================================================================
  // Epoch of the start beat
  // ===========================================================================
  logic [EPOCH_BITS-1:0] bus_epoch_r;

  always_ff @(posedge i_clk) begin
    if (i_seg_valid != '0) begin
      bus_epoch_r <= i_epoch;
    end
  end

  // One number, chosen freely and held, is followed from its start beat to
  // the write lanes with the epoch of its start beat.
  logic                  track_stamp;
  logic                  track_seen_r;
  logic [EPOCH_BITS-1:0] track_epoch_r;
  logic                  track_ok;

  assign track_stamp = beat_any && ((i_track - seq) < SEQ_BITS'(stamped));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_seen_r <= 1'b0;
    end else if (track_stamp) begin
      track_seen_r <= 1'b1;
    end
    if (track_stamp) begin
      track_epoch_r <= beat_epoch;
    end
  end

  always_comb begin
    track_ok = 1'b1;
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      if (wr_valid[lane] && (wr_win[lane].seq == i_track)) begin
        track_ok = track_ok && track_seen_r && (wr_win[lane].epoch == track_epoch_r);
      end
    end
    if (pend && (pend_stamp.seq == i_track)) begin
      track_ok = track_ok && track_seen_r && (pend_stamp.epoch == track_epoch_r);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FORMAL
  logic                init_r = 1'b1;
  logic [SEQ_BITS-1:0] track_r;

  always_ff @(posedge i_clk) begin
    init_r  <= 1'b0;
    track_r <= i_track;
  end

  f_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  f_track_held :
  assume property (@(posedge i_clk) init_r || (i_track == track_r));

  // Numbering and stamps are state of nwl_rx, so they hold in reset cycles
  // too. Only the power-up cycle, whose state is not defined, is left out.
  f_lanes :
  assert property (@(posedge i_clk) init_r || lanes_ok);

  f_pend_follows :
  assert property (@(posedge i_clk) init_r || !pend
                   || follows(front, pend_stamp.seq, pend_stamp.gap));

  f_next_follows :
  assert property (@(posedge i_clk) init_r || follows(pend ? pend_stamp.seq : front, seq, gap));

  f_gap_small :
  assert property (@(posedge i_clk) init_r || ((gap <= GAP_BITS'(SEG_COUNT))
                   && (!pend || (pend_stamp.gap <= GAP_BITS'(SEG_COUNT)))));

  // Epoch stamps
  f_beat_epoch :
  assert property (@(posedge i_clk) init_r || !beat_any || (beat_epoch == bus_epoch_r));

  f_track_epoch :
  assert property (@(posedge i_clk) init_r || track_ok);

  // Reach
  c_pend_lane :
  cover property (@(posedge i_clk) i_rst_n && wr_valid[0] && (wr_win[0].seq == i_track)
                  && (wr_win[0].epoch != beat_epoch) && beat_any);

  c_gap :
  cover property (@(posedge i_clk) i_rst_n && wr_valid[0] && (wr_win[0].gap != '0));

  c_reset_lanes :
  cover property (@(posedge i_clk) !init_r && !i_rst_n && wr_valid[1]
                  && (wr_win[1].seq == i_track));
`else
  // The power-up cycle has no defined state, so a flag that starts high
  // leaves it out
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Numbering
  a_lanes :
  assert property (@(posedge i_clk) init_r || lanes_ok);

  a_pend_follows :
  assert property (@(posedge i_clk) init_r || !pend
                   || follows(front, pend_stamp.seq, pend_stamp.gap));

  a_next_follows :
  assert property (@(posedge i_clk) init_r || follows(pend ? pend_stamp.seq : front, seq, gap));

  a_gap_small :
  assert property (@(posedge i_clk) init_r || ((gap <= GAP_BITS'(SEG_COUNT))
                   && (!pend || (pend_stamp.gap <= GAP_BITS'(SEG_COUNT)))));

  // Epoch stamps
  a_beat_epoch :
  assert property (@(posedge i_clk) init_r || !beat_any || (beat_epoch == bus_epoch_r));

  a_track_epoch :
  assert property (@(posedge i_clk) init_r || track_ok);
`endif

endmodule
