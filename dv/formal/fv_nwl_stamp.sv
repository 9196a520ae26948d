// =============================================================================
// fv_nwl_stamp.sv : Formal harness for sequence numbers and epoch stamps
// =============================================================================

module fv_nwl_stamp
  import nwl_pkg::*, fv_nwl_pkg::*;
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
  logic [LANE_COUNT-1:0][SEQ_BITS-1:0] wr_seq;
  logic [LANE_COUNT-1:0][GAP_BITS-1:0] wr_gap;
  logic [  SEQ_BITS-1:0]               front;
  logic                                lanes_ok;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [  SEQ_BITS-1:0]               last_wr_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      wr_seq[lane] = wr_win[lane].seq;
      wr_gap[lane] = wr_win[lane].gap;
    end
  end

  fv_nwl_numbering #(
      .LANES(LANE_COUNT)
  ) u_numbering (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (wr_valid),
      .i_seq   (wr_seq),
      .i_gap   (wr_gap),
      .o_ok    (lanes_ok),
      .o_last  (front),
      .o_last_r(last_wr_r)
  );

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
  logic init_r;

  fv_nwl_reset_first u_reset_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_init (init_r)
  );

  // Numbering and stamps are state of nwl_rx, so they hold in reset cycles
  // too. Only the power-up cycle, whose state is not defined, is left out.
  a_lanes :
  assert property (@(posedge i_clk) init_r || lanes_ok);

  a_pend_follows :
  assert property (@(posedge i_clk) init_r || !pend
                   || seq_follows(front, pend_stamp.seq, pend_stamp.gap));

  a_next_follows :
  assert property (@(posedge i_clk) init_r
                   || seq_follows(pend ? pend_stamp.seq : front, seq, gap));

  a_gap_small :
  assert property (@(posedge i_clk) init_r || ((gap <= GAP_BITS'(SEG_COUNT))
                   && (!pend || (pend_stamp.gap <= GAP_BITS'(SEG_COUNT)))));

  // Epoch stamps
  a_beat_epoch :
  assert property (@(posedge i_clk) init_r || !beat_any || (beat_epoch == bus_epoch_r));

  a_track_epoch :
  assert property (@(posedge i_clk) init_r || track_ok);

`ifdef FORMAL
  fv_nwl_track_held #(
      .TRACK_BITS(SEQ_BITS)
  ) u_track_held (
      .i_clk  (i_clk),
      .i_init (init_r),
      .i_track(i_track)
  );

  // Reach
  c_pend_lane :
  cover property (@(posedge i_clk) i_rst_n && wr_valid[0] && (wr_win[0].seq == i_track)
                  && (wr_win[0].epoch != beat_epoch) && beat_any);

  c_gap :
  cover property (@(posedge i_clk) i_rst_n && wr_valid[0] && (wr_win[0].gap != '0));

  c_reset_lanes :
  cover property (@(posedge i_clk) !init_r && !i_rst_n && wr_valid[1]
                  && (wr_win[1].seq == i_track));
`endif

endmodule
