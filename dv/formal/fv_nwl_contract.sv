// =============================================================================
// fv_nwl_contract.sv : Formal harness for the window FIFO at line rate
// =============================================================================

module fv_nwl_contract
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
    input logic                  i_prog_ok
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int BEAT_STARTS = 2;
  localparam int DEFICIT_LIMIT = 16;
  localparam int DEFICIT_BITS = $clog2(DEFICIT_LIMIT + SEG_COUNT + 1);
  localparam int START_BITS = $clog2(SEG_COUNT + 1);
  localparam int WIN_COUNT_BITS = $clog2(WFIFO_DEPTH + 1);
  localparam int BACKLOG_BITS = WIN_COUNT_BITS + 2;
  localparam int DROP_BITS = 3;

  // Backlog over the deficit while the FIFO runs dry: four windows in the
  // capture register, one pending, four starts in the input register and
  // four arriving
  localparam int BACKLOG_SLACK = 3 * MAX_STARTS + 1;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic        [           1:0]                win_valid;
  nwl_win_t    [           1:0]                win;
  logic        [BANK_COUNT-1:0][DROP_BITS-1:0] inflight_inc;
  logic        [BANK_COUNT-1:0][DROP_BITS-1:0] inflight_dec;
  nwl_rx_evt_t                                 evt;
  logic        [  SEQ_BITS-1:0]                next_seq;

  nwl_rx u_dut (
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

  // ===========================================================================
  // Start rate
  // ===========================================================================
  // The deficit is the excess of starts over two a beat, so at most 2n + 16
  // starts in any n beats is the same as a deficit of at most 16.
  logic [  START_BITS-1:0] start_count;
  logic [DEFICIT_BITS-1:0] deficit_r;
  logic [DEFICIT_BITS-1:0] deficit_nxt;

  always_comb begin
    logic [DEFICIT_BITS:0] deficit_sum;
    start_count = '0;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      start_count = start_count + START_BITS'(i_seg_valid[seg] & i_seg_start[seg]);
    end
    deficit_sum = (DEFICIT_BITS + 1)'(deficit_r) + (DEFICIT_BITS + 1)'(start_count);
    if (deficit_sum <= (DEFICIT_BITS + 1)'(BEAT_STARTS)) begin
      deficit_nxt = '0;
    end else begin
      deficit_nxt = DEFICIT_BITS'(deficit_sum - (DEFICIT_BITS + 1)'(BEAT_STARTS));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '0;
    end else begin
      deficit_r <= deficit_nxt;
    end
  end

  // ===========================================================================
  // Windows owed to the FIFO
  // ===========================================================================
  // Every start in the input register, the pending window and every window in
  // the capture register will be written to the FIFO or dropped before.
  logic [    START_BITS-1:0] beat_starts;
  logic [  BACKLOG_BITS-1:0] backlog;
  logic [WIN_COUNT_BITS-1:0] win_count;
  logic [     DROP_BITS-1:0] win_drop;

  // The drop decision itself, a cycle ahead of the registered drop report
  assign win_count = u_dut.u_wfifo.count_r;
  assign win_drop  = u_dut.u_wfifo.drop_count_nxt;

  always_comb begin
    beat_starts = '0;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      beat_starts = beat_starts + START_BITS'(u_dut.beat_valid_r[seg] & u_dut.beat_start_r[seg]);
    end
    backlog = BACKLOG_BITS'(win_count) + BACKLOG_BITS'(beat_starts) + BACKLOG_BITS'(u_dut.pend_r);
    for (int lane = 0; lane < MAX_STARTS; lane++) begin
      backlog = backlog + BACKLOG_BITS'(u_dut.cap_valid_r[lane]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FORMAL
  logic init_r;

  fv_nwl_reset_first u_reset_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_init (init_r)
  );

  // Inputs
  f_beat_starts :
  assume property (@(posedge i_clk) !i_rst_n || (start_count <= START_BITS'(MAX_STARTS)));

  f_start_rate :
  assume property (@(posedge i_clk) !i_rst_n || (deficit_nxt <= DEFICIT_BITS'(DEFICIT_LIMIT)));

  // Window FIFO
  f_no_drop :
  assert property (@(posedge i_clk) !i_rst_n || (win_drop == '0));

  f_room :
  assert property (@(posedge i_clk) !i_rst_n || (win_count < WIN_COUNT_BITS'(WFIFO_DEPTH)));

  // Bookkeeping that makes the checks inductive
  f_backlog :
  assert property (@(posedge i_clk) !i_rst_n
                   || (backlog <= BACKLOG_BITS'(deficit_r) + BACKLOG_BITS'(BACKLOG_SLACK)));

  f_held_starts :
  assert property (@(posedge i_clk) !i_rst_n || (beat_starts <= START_BITS'(MAX_STARTS)));

  f_held_deficit :
  assert property (@(posedge i_clk) !i_rst_n || (deficit_r <= DEFICIT_BITS'(DEFICIT_LIMIT)));

  // Reach
  c_deficit_limit :
  cover property (@(posedge i_clk) i_rst_n && (deficit_r == DEFICIT_BITS'(DEFICIT_LIMIT)));

  c_win_count :
  cover property (@(posedge i_clk) i_rst_n && (win_count >= WIN_COUNT_BITS'(DEFICIT_LIMIT)));
`else
  // Inputs
  a_beat_starts :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) start_count <= START_BITS'(MAX_STARTS));

  a_start_rate :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    deficit_nxt <= DEFICIT_BITS'(DEFICIT_LIMIT));

  // Window FIFO
  a_no_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_drop == '0);

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_count < WIN_COUNT_BITS'(WFIFO_DEPTH));

  // Bookkeeping
  a_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    backlog <= BACKLOG_BITS'(deficit_r) + BACKLOG_BITS'(BACKLOG_SLACK));

  a_held_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_starts <= START_BITS'(MAX_STARTS));

  a_held_deficit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deficit_r <= DEFICIT_BITS'(DEFICIT_LIMIT));

  // Reach
  c_deficit_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    deficit_r == DEFICIT_BITS'(DEFICIT_LIMIT));

  c_win_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    win_count >= WIN_COUNT_BITS'(DEFICIT_LIMIT));
`endif

  // Outputs outside the FIFO occupancy are not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{win_valid, win, inflight_inc, inflight_dec, evt, next_seq};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
