// =============================================================================
// fv_nwl_chain.sv : Formal harness for order and epoch through the steps
// =============================================================================

module fv_nwl_chain
  import nwl_pkg::*;
#(
    parameter int CHAIN_STEPS = STEP_COUNT,
    // Read only by the formal checks
    /* verilator lint_off UNUSEDPARAM */
    parameter bit RESET_ONCE  = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic            [           1:0]                 i_win_valid,
    input nwl_win_t        [           1:0]                 i_win,
    input nwl_port_entry_t [BANK_COUNT-1:0][PORT_COUNT-1:0] i_port_table,
    input nwl_tbl_req_t                                     i_tbl_req,
    input logic            [    SEQ_BITS-1:0]               i_track
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // Position 0 is the dispatch register, position 8k + c is cycle c of step k
  // and position 8k + 8 the output register of step k.
  localparam int LANES = 2;
  localparam int DEPTH = STEP_CYCLES * CHAIN_STEPS;
  localparam int POSITIONS = DEPTH + 1;
  localparam int LAST_CYCLE = STEP_CYCLES - 1;
  localparam int AGE_BITS = $clog2(DEPTH + 3);
  localparam logic [AGE_BITS-1:0] AGE_GONE = AGE_BITS'(DEPTH + 2);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic     [ENGINE_COUNT-1:0][POSITIONS-1:0] pos_valid;
  nwl_ctx_t [ENGINE_COUNT-1:0][POSITIONS-1:0] pos_ctx;

  fv_nwl_steps #(
      .CHAIN_STEPS(CHAIN_STEPS)
  ) u_steps (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_win_valid (i_win_valid),
      .i_win       (i_win),
      .i_port_table(i_port_table),
      .i_tbl_req   (i_tbl_req),
      .o_pos_valid (pos_valid),
      .o_pos_ctx   (pos_ctx)
  );

  // ===========================================================================
  // Context positions
  // ===========================================================================
  logic [ENGINE_COUNT-1:0][POSITIONS-1:0][  SEQ_BITS-1:0] pos_seq;
  logic [ENGINE_COUNT-1:0][POSITIONS-1:0][EPOCH_BITS-1:0] pos_epoch;
  logic [ENGINE_COUNT-1:0][POSITIONS-1:0][  GAP_BITS-1:0] pos_gap;
  logic [ENGINE_COUNT-1:0][POSITIONS-1:0][ PORT_BITS-1:0] pos_port;

  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_pos_engine
    for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_pos
      assign pos_seq[engine][pos]   = pos_ctx[engine][pos].seq;
      assign pos_epoch[engine][pos] = pos_ctx[engine][pos].epoch;
      assign pos_gap[engine][pos]   = pos_ctx[engine][pos].gap;
      assign pos_port[engine][pos]  = pos_ctx[engine][pos].port;
    end
  end

  // ===========================================================================
  // Table reads of every step
  // ===========================================================================
  // The microcode is read with the context entering the step, the transition
  // table with the context in the last cycle of the step. Both bank selects
  // are checked whether or not the step reads, which is the stronger check
  // and keeps the context state and the step datapath out of the proof.
  logic [CHAIN_STEPS-1:0][ENGINE_COUNT-1:0] uc_rd_bank;
  logic [CHAIN_STEPS-1:0][ENGINE_COUNT-1:0] tc_bank;

  for (genvar step = 0; step < CHAIN_STEPS; step++) begin : g_read
    assign uc_rd_bank[step] = u_steps.g_stage[step].u_stage.uc_rd_bank;
    assign tc_bank[step]    = u_steps.g_stage[step].u_stage.tc_bank;
  end

  // ===========================================================================
  // Packet numbering
  // ===========================================================================
  // The harness numbers the windows by arrival and the exits in the merge
  // order of nwl_out, the engine named by the turn first. The sequence
  // numbers of the windows are free, so a lost, repeated or reordered context
  // shows as wrong stamps at the exit of the tracked packet.
  logic [POSITIONS-1:0][       1:0]                 slot_count;
  logic [POSITIONS-1:0]                             slot_single;
  logic [ENGINE_COUNT-1:0][POSITIONS-1:0][  SEQ_BITS-1:0] held_seq;
  logic [ENGINE_COUNT-1:0][POSITIONS-1:0][EPOCH_BITS-1:0] held_epoch;
  logic [ENGINE_COUNT-1:0][POSITIONS-1:0][  GAP_BITS-1:0] held_gap;
  logic [ENGINE_COUNT-1:0][POSITIONS-1:0][ PORT_BITS-1:0] held_port;

  // Stamps read only where the context is valid, so that a stamp held over
  // an idle cycle never enters a check
  for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_slot
    assign slot_count[pos]  = 2'(pos_valid[0][pos]) + 2'(pos_valid[1][pos]);
    assign slot_single[pos] = pos_valid[0][pos] ^ pos_valid[1][pos];
    for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_engine
      assign held_seq[engine][pos]   = pos_valid[engine][pos] ? pos_seq[engine][pos] : '0;
      assign held_epoch[engine][pos] = pos_valid[engine][pos] ? pos_epoch[engine][pos] : '0;
      assign held_gap[engine][pos]   = pos_valid[engine][pos] ? pos_gap[engine][pos] : '0;
      assign held_port[engine][pos]  = pos_valid[engine][pos] ? pos_port[engine][pos] : '0;
    end
  end

  logic [SEQ_BITS-1:0] in_ord_r;
  logic [SEQ_BITS-1:0] out_ord_r;
  logic                exit_turn_r;
  logic [       1:0]   exit_count;

  assign exit_count = slot_count[DEPTH];

  // The exit counters advance exactly as one position of the order sum
  // below, so that the sum of a cycle repeats the previous one term by term.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_ord_r    <= '0;
      out_ord_r   <= '0;
      exit_turn_r <= 1'b0;
    end else begin
      in_ord_r    <= in_ord_r + SEQ_BITS'(i_win_valid[0]) + SEQ_BITS'(i_win_valid[1]);
      out_ord_r   <= out_ord_r + SEQ_BITS'(exit_count);
      exit_turn_r <= exit_turn_r ^ slot_single[DEPTH];
    end
  end

  // ===========================================================================
  // Tracked packet
  // ===========================================================================
  // One arrival number, chosen freely and held, is followed from dispatch to
  // the exit with the stamps it came with.
  logic                  track_in;
  logic                  track_engine_in;
  logic [  SEQ_BITS-1:0] track_seq_in;
  logic [EPOCH_BITS-1:0] track_epoch_in;
  logic [  GAP_BITS-1:0] track_gap_in;
  logic [ PORT_BITS-1:0] track_port_in;
  logic                  track_port_read_ok;
  logic                  track_engine_r;
  logic [  SEQ_BITS-1:0] track_seq_r;
  logic [EPOCH_BITS-1:0] track_epoch_r;
  logic [  GAP_BITS-1:0] track_gap_r;
  logic [ PORT_BITS-1:0] track_port_r;
  logic                  track_bank;

  // Lane 0 goes to the engine of the dispatch turn, lane 1 to the other one.
  // The port start entry is read at dispatch from the bank of the window.
  always_comb begin
    track_in           = 1'b0;
    track_engine_in    = 1'b0;
    track_seq_in       = '0;
    track_epoch_in     = '0;
    track_gap_in       = '0;
    track_port_in      = '0;
    track_port_read_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_win_valid[lane] && (in_ord_r + SEQ_BITS'(lane) == i_track)) begin
        track_in           = 1'b1;
        track_engine_in    = u_steps.u_disp.next_engine_r ^ lane[0];
        track_seq_in       = i_win[lane].seq;
        track_epoch_in     = i_win[lane].epoch;
        track_gap_in       = i_win[lane].gap;
        track_port_in      = i_win[lane].port;
        track_port_read_ok = u_steps.u_disp.lane_entry[lane]
                           == i_port_table[i_win[lane].epoch[0]][i_win[lane].port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && track_in) begin
      track_engine_r <= track_engine_in;
      track_seq_r    <= track_seq_in;
      track_epoch_r  <= track_epoch_in;
      track_gap_r    <= track_gap_in;
      track_port_r   <= track_port_in;
    end
  end

  assign track_bank = track_epoch_r[0];

  // Cycles since the tracked packet arrived, 0 before and AGE_GONE once it
  // has left. The packet is at position age - 1 of its engine.
  logic [AGE_BITS-1:0] track_age_r;
  logic                track_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_age_r <= '0;
    end else if (track_in) begin
      track_age_r <= AGE_BITS'(1);
    end else if ((track_age_r != '0) && (track_age_r != AGE_GONE)) begin
      track_age_r <= track_age_r + 1'b1;
    end
  end

  assign track_live = (track_age_r != '0) && (track_age_r != AGE_GONE);

  logic [ENGINE_COUNT-1:0][POSITIONS-1:0] track_at;

  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_track_at
    for (genvar pos = 0; pos < POSITIONS; pos++) begin : g_pos
      assign track_at[engine][pos] = (track_engine_r == engine[0])
                                   && (track_age_r == AGE_BITS'(pos + 1));
    end
  end

  // ===========================================================================
  // Order and stamps of the tracked packet
  // ===========================================================================
  // The contexts ahead of the tracked packet, counted from the exit, add up
  // to its arrival number. Its stamps are those recorded at dispatch.
  logic                chain_pair_ok;
  logic                chain_turn;
  logic [SEQ_BITS-1:0] chain_next;
  logic                track_order_ok;
  logic                track_stamps_ok;
  logic                track_reads_ok;

  always_comb begin
    logic turn;
    logic [SEQ_BITS-1:0] expect_num;
    logic pair_ok;
    logic order_ok;
    logic stamps_ok;
    turn       = exit_turn_r;
    expect_num = out_ord_r;
    pair_ok    = 1'b1;
    order_ok   = 1'b1;
    stamps_ok  = 1'b1;
    for (int pos = DEPTH; pos >= 0; pos--) begin
      pair_ok = pair_ok && (!pos_valid[!turn][pos] || pos_valid[turn][pos]);
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        if (track_at[engine][pos]) begin
          order_ok  = pos_valid[engine][pos]
                    && ((engine[0] == turn) ? (expect_num == i_track)
                        : (pos_valid[!engine[0]][pos] && (expect_num + 1'b1 == i_track)));
          stamps_ok = (held_seq[engine][pos] == track_seq_r)
                    && (held_epoch[engine][pos] == track_epoch_r)
                    && (held_gap[engine][pos] == track_gap_r)
                    && (held_port[engine][pos] == track_port_r);
        end
      end
      expect_num = expect_num + SEQ_BITS'(slot_count[pos]);
      turn       = turn ^ slot_single[pos];
    end
    chain_pair_ok   = pair_ok;
    chain_turn      = turn;
    chain_next      = expect_num;
    track_order_ok  = order_ok;
    track_stamps_ok = stamps_ok;

    // Microcode read at the step input, transition read in the last cycle
    track_reads_ok  = 1'b1;
    for (int step = 0; step < CHAIN_STEPS; step++) begin
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        if (track_at[engine][STEP_CYCLES*step]) begin
          track_reads_ok = track_reads_ok && (uc_rd_bank[step][engine] == track_bank);
        end
        if (track_at[engine][STEP_CYCLES*step+LAST_CYCLE]) begin
          track_reads_ok = track_reads_ok && (tc_bank[step][engine] == track_bank);
        end
      end
    end
  end

  // ===========================================================================
  // Exit stream in merge order
  // ===========================================================================
  logic                           exit_first;
  logic [LANES-1:0]               exit_valid;
  logic [LANES-1:0][SEQ_BITS-1:0] exit_num;
  logic [LANES-1:0]               exit_tracked;
  logic [LANES-1:0]               exit_ok;

  assign exit_first = exit_turn_r;

  // The exit with the tracked number is the tracked packet, exactly its
  // pipeline delay after dispatch and with the stamps it came with
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic engine;
      engine             = exit_first ^ lane[0];
      exit_valid[lane]   = pos_valid[engine][DEPTH];
      exit_num[lane]     = out_ord_r + SEQ_BITS'(lane);
      exit_tracked[lane] = exit_valid[lane] && (exit_num[lane] == i_track);
      exit_ok[lane]      = (track_age_r == AGE_BITS'(DEPTH + 1))
                         && (pos_seq[engine][DEPTH] == track_seq_r)
                         && (pos_epoch[engine][DEPTH] == track_epoch_r)
                         && (pos_gap[engine][DEPTH] == track_gap_r)
                         && (pos_port[engine][DEPTH] == track_port_r);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FORMAL
  logic init_r;

  fv_nwl_reset_once #(
      .RESET_ONCE(RESET_ONCE)
  ) u_reset_once (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_init (init_r)
  );

  fv_nwl_track_held #(
      .TRACK_BITS(SEQ_BITS)
  ) u_track_held (
      .i_clk  (i_clk),
      .i_init (init_r),
      .i_track(i_track)
  );

  // Inputs, as the window FIFO presents them. Dispatch discards the windows
  // of a reset cycle, so the lanes are free there. Sequence numbers and all
  // other window fields are free.
  f_lane_pair :
  assume property (@(posedge i_clk) !i_rst_n || !i_win_valid[1] || i_win_valid[0]);

  // Exits in order, lane 1 only with lane 0, none lost or repeated. The exit
  // register still shows its contexts in the first reset cycle, so these and
  // the checks on registers below hold in every cycle but the power-up one.
  f_exit_pair :
  assert property (@(posedge i_clk) init_r || !exit_valid[1] || exit_valid[0]);

  f_exit_lane0 :
  assert property (@(posedge i_clk) init_r || !exit_tracked[0] || exit_ok[0]);

  f_exit_lane1 :
  assert property (@(posedge i_clk) init_r || !exit_tracked[1] || exit_ok[1]);

  // Contexts in flight, the engine second in turn only with the first, and
  // the engine turn of dispatch
  f_chain_pair :
  assert property (@(posedge i_clk) init_r || chain_pair_ok);

  f_chain_turn :
  assert property (@(posedge i_clk) init_r || (chain_turn == u_steps.u_disp.next_engine_r));

  f_chain_count :
  assert property (@(posedge i_clk) init_r || (chain_next == in_ord_r));

  // Tracked packet in place and in order, stamps kept, and every table read
  // in its own bank
  f_track_age :
  assert property (@(posedge i_clk) init_r || (track_age_r <= AGE_GONE));

  f_track_order :
  assert property (@(posedge i_clk) init_r || !track_live || track_order_ok);

  f_track_stamps :
  assert property (@(posedge i_clk) init_r || !track_live || track_stamps_ok);

  f_track_reads :
  assert property (@(posedge i_clk) init_r || (track_reads_ok && track_port_read_ok));

  // Numbers handed out since the tracked packet arrived. A number not in
  // flight lies outside the numbers between the exits and the arrivals. The
  // fresh check is on the input lanes, so it is made only out of reset.
  f_track_live :
  assert property (@(posedge i_clk) init_r || !track_live
                   || ((in_ord_r - i_track >= SEQ_BITS'(1))
                       && (in_ord_r - i_track <= SEQ_BITS'(LANES) * SEQ_BITS'(track_age_r))));

  f_track_away :
  assert property (@(posedge i_clk) init_r || track_live
                   || (i_track - out_ord_r >= in_ord_r - out_ord_r));

  f_track_fresh :
  assert property (@(posedge i_clk) !i_rst_n || !track_live || !track_in);

  // Reach
  c_track_exit :
  cover property (@(posedge i_clk) i_rst_n && exit_tracked[1] && track_at[!exit_first][DEPTH]);

  c_exit_pair :
  cover property (@(posedge i_clk) i_rst_n && (exit_valid == 2'b11) && exit_first);

  c_exit_single :
  cover property (@(posedge i_clk) i_rst_n && (exit_count == 2'd1) && exit_first
                  && (out_ord_r == SEQ_BITS'(3)));

  // Reach after a reset that cuts off contexts in flight
  if (!RESET_ONCE) begin : g_reset_cover
    logic rerun_r;

    always_ff @(posedge i_clk) begin
      if (init_r) begin
        rerun_r <= 1'b0;
      end else if (!i_rst_n && (chain_next != out_ord_r)) begin
        rerun_r <= 1'b1;
      end
    end

    c_reset_exit :
    cover property (@(posedge i_clk) !init_r && !i_rst_n && (exit_valid == 2'b11) && exit_first);

    c_rerun_track_exit :
    cover property (@(posedge i_clk) i_rst_n && rerun_r && exit_tracked[1]
                    && track_at[!exit_first][DEPTH]);
  end
`else
  // Inputs, as the window FIFO presents them
  a_lane_pair :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_win_valid[1] |-> i_win_valid[0]);

  // Exits in order, lane 1 only with lane 0, none lost or repeated
  a_exit_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_valid[1] |-> exit_valid[0]);

  a_exit_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_tracked[0] |-> exit_ok[0]);

  a_exit_lane1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_tracked[1] |-> exit_ok[1]);

  a_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chain_pair_ok && (chain_turn == u_steps.u_disp.next_engine_r) && (chain_next == in_ord_r));

  // Tracked packet in place and in order, stamps kept, and every table read
  // in its own bank
  a_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (track_age_r <= AGE_GONE) && (!track_live || (track_order_ok && track_stamps_ok)));

  a_track_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_reads_ok && track_port_read_ok);

  // Numbers handed out since the tracked packet arrived
  a_track_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_live |-> ((in_ord_r - i_track >= SEQ_BITS'(1))
                    && (in_ord_r - i_track <= SEQ_BITS'(LANES) * SEQ_BITS'(track_age_r))
                    && !track_in));

  a_track_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !track_live |-> (i_track - out_ord_r >= in_ord_r - out_ord_r));
`endif

endmodule
