// =============================================================================
// fv_nwl_out.sv : Formal harness for the in-order result merge
// =============================================================================

module fv_nwl_out
  import nwl_pkg::*, fv_nwl_pkg::*;
#(
    parameter int ORD_BITS = $clog2(RFIFO_DEPTH) + 2,
    parameter bit FULL_COMPARE = 1'b1
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic     [ENGINE_COUNT-1:0] i_ctx_valid,
    input nwl_ctx_t [ENGINE_COUNT-1:0] i_ctx,
    input logic                        i_res_ready,
    input logic     [    ORD_BITS-1:0] i_track
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int LANES = 2;
  localparam int DEPTH = RFIFO_DEPTH;
  localparam int INDEX_BITS = $clog2(DEPTH);
  localparam int COUNT_BITS = INDEX_BITS + 1;
  localparam int LANE_BITS = 2;
  localparam int FILL_LIMIT = 4;
  localparam int PROGRESS_LIMIT = 2;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic        [LANES-1:0] res_valid;
  nwl_result_t [LANES-1:0] res;
  logic        [      1:0] drop;

  nwl_out u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ctx_valid(i_ctx_valid),
      .i_ctx      (i_ctx),
      .o_res_valid(res_valid),
      .i_res_ready(i_res_ready),
      .o_res      (res),
      .o_drop     (drop)
  );

  // ===========================================================================
  // Result fields of a context, and saturating gap sum
  // ===========================================================================
  // The window, state and index of a context are not part of a result
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic nwl_result_t result_of(input nwl_ctx_t ctx);
    nwl_result_t result;
    result.seq        = ctx.seq;
    result.port       = ctx.port;
    result.epoch      = ctx.epoch;
    result.key        = ctx.key;
    result.map        = ctx.map;
    result.map_count  = ctx.map_count;
    result.end_offset = ctx.offset;
    result.exc        = ctx.exc;
    result.gap        = ctx.gap;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Without FULL_COMPARE the key and the map are left out of every compare,
  // so their RAM bits drop out of the model.
  function automatic nwl_result_t visible(input nwl_result_t result);
    nwl_result_t seen;
    seen = result;
    if (!FULL_COMPARE) begin
      seen.key = '0;
      seen.map = '0;
    end
    return seen;
  endfunction

  // ===========================================================================
  // Dispatch order of the inputs
  // ===========================================================================
  // Packets leave the engines in dispatch order, so the engine named by the
  // turn holds the older packet. Lane 0 is the older packet here.
  logic                    turn_r;
  logic        [LANES-1:0] in_valid;
  nwl_result_t [LANES-1:0] in_res;

  always_comb begin
    in_valid[0] = i_ctx_valid[turn_r];
    in_valid[1] = i_ctx_valid[!turn_r];
    in_res[0]   = result_of(i_ctx[turn_r]);
    in_res[1]   = result_of(i_ctx[!turn_r]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
    end else begin
      turn_r <= turn_r ^ (in_valid[0] ^ in_valid[1]);
    end
  end

  // ===========================================================================
  // Keep or drop, seen on o_drop two cycles after the input
  // ===========================================================================
  logic        [    LANES-1:0] stage1_valid_r;
  nwl_result_t [    LANES-1:0] stage1_res_r;
  logic        [    LANES-1:0] stage2_valid_r;
  nwl_result_t [    LANES-1:0] stage2_res_r;
  logic        [LANE_BITS-1:0] stage2_count;
  logic        [LANE_BITS-1:0] kept_count;
  logic        [    LANES-1:0] kept;
  nwl_result_t [    LANES-1:0] kept_res;
  logic        [ GAP_BITS-1:0] carry_r;
  logic        [ GAP_BITS-1:0] carry_nxt;
  logic        [ GAP_BITS-1:0] carry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= '0;
      stage2_valid_r <= '0;
    end else begin
      stage1_valid_r <= in_valid;
      stage2_valid_r <= stage1_valid_r;
    end
    stage1_res_r <= in_res;
    stage2_res_r <= stage1_res_r;
  end

  // The youngest results are the ones dropped
  always_comb begin
    stage2_count = LANE_BITS'(stage2_valid_r[0]) + LANE_BITS'(stage2_valid_r[1]);
    kept_count   = (drop > stage2_count) ? '0 : stage2_count - drop;
    carry        = carry_r;
    for (int lane = 0; lane < LANES; lane++) begin
      kept[lane]     = stage2_valid_r[lane] && (LANE_BITS'(lane) < kept_count);
      kept_res[lane] = stage2_res_r[lane];
      if (kept[lane]) begin
        kept_res[lane].gap = gap_sum(stage2_res_r[lane].gap, carry, 2'd0);
        carry              = '0;
      end else if (stage2_valid_r[lane]) begin
        carry = gap_sum(carry, stage2_res_r[lane].gap, 2'd1);
      end
    end
    carry_nxt = carry;
  end

  // ===========================================================================
  // Result numbering
  // ===========================================================================
  // Kept results are numbered in order. The kept number counts results kept,
  // the delivered number results taken from the output.
  logic [ ORD_BITS-1:0] kept_ord_r;
  logic [ ORD_BITS-1:0] kept_ord_nxt;
  logic [ ORD_BITS-1:0] deliv_ord_r;
  logic [LANE_BITS-1:0] shown_count;
  logic [LANE_BITS-1:0] dut_skid;
  logic [  LANE_BITS:0] ahead_count;
  logic [ ORD_BITS-1:0] pending;
  logic [ ORD_BITS-1:0] in_flight;
  logic [ ORD_BITS-1:0] fill_r;
  logic [ ORD_BITS-1:0] room;
  logic [LANE_BITS-1:0] room_count;

  assign shown_count  = LANE_BITS'(res_valid[0]) + LANE_BITS'(res_valid[1]);
  assign dut_skid     = LANE_BITS'(u_dut.skid_valid_r[0]) + LANE_BITS'(u_dut.skid_valid_r[1]);
  assign ahead_count  = (LANE_BITS + 1)'(shown_count) + (LANE_BITS + 1)'(dut_skid);
  assign kept_ord_nxt = kept_ord_r + ORD_BITS'(kept_count);
  assign pending      = kept_ord_r - deliv_ord_r;
  assign in_flight    = kept_ord_nxt - deliv_ord_r;

  // The FIFO holds the results kept and not yet in the skid or output
  // register. The keep decision seen on o_drop was taken on the fill of the
  // cycle before.
  assign room         = ORD_BITS'(DEPTH) - fill_r;
  assign room_count   = (room < ORD_BITS'(stage2_count)) ? LANE_BITS'(room) : stage2_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r     <= '0;
      kept_ord_r  <= '0;
      deliv_ord_r <= '0;
      fill_r      <= '0;
    end else begin
      carry_r     <= carry_nxt;
      kept_ord_r  <= kept_ord_nxt;
      deliv_ord_r <= deliv_ord_r + (i_res_ready ? ORD_BITS'(shown_count) : '0);
      fill_r      <= in_flight - ORD_BITS'(shown_count) - ORD_BITS'(dut_skid);
    end
  end

  // ===========================================================================
  // Tracked result
  // ===========================================================================
  // One kept number, chosen freely and held, is followed from the keep
  // decision to the output. The input fields, sequence number included, are
  // left free, so a result lost, repeated or reordered shows as a wrong field
  // at the tracked position.
  nwl_result_t                track_res_r;
  logic                       track_carried_r;
  logic        [ORD_BITS-1:0] track_left;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_rst_n && kept[lane] && (kept_ord_r + ORD_BITS'(lane) == i_track)) begin
        track_res_r     <= visible(kept_res[lane]);
        track_carried_r <= kept_res[lane].gap != stage2_res_r[lane].gap;
      end
    end
  end

  assign track_left = i_track - deliv_ord_r;

  // ===========================================================================
  // Output history
  // ===========================================================================
  logic       ready_always_r;
  logic [1:0] wait_r;
  logic       reset_last_r;

  always_ff @(posedge i_clk) begin
    reset_last_r <= !i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_always_r <= 1'b1;
      wait_r         <= '0;
    end else begin
      ready_always_r <= ready_always_r && i_res_ready;
      if ((pending != '0) && !res_valid[0]) begin
        wait_r <= (wait_r == 2'd3) ? wait_r : wait_r + 2'd1;
      end else begin
        wait_r <= '0;
      end
    end
  end

  // ===========================================================================
  // Design state named for the checks
  // ===========================================================================
  logic                                         dut_turn;
  logic        [     LANES-1:0]                 dut_m1_valid;
  nwl_result_t [     LANES-1:0]                 dut_m1_res;
  logic        [     LANES-1:0][  GAP_BITS-1:0] dut_m1_lost;
  logic        [  GAP_BITS-1:0]                 dut_m1_lost_both;
  logic        [  GAP_BITS-1:0]                 dut_carry;
  logic        [INDEX_BITS-1:0]                 dut_wr_ptr;
  logic        [INDEX_BITS-1:0]                 dut_head;
  logic        [COUNT_BITS-1:0]                 dut_count;
  logic        [COUNT_BITS-1:0]                 dut_unread;
  logic        [ LANE_BITS-1:0]                 dut_held;
  nwl_result_t [     LANES-1:0]                 dut_bank_out;
  nwl_result_t [     LANES-1:0]                 dut_skid_res;
  logic        [     LANES-1:0]                 dut_skid_valid;
  logic        [   LANE_BITS:0]                 behind_count;
  logic                                         pair_ready;
  nwl_result_t [     LANES-1:0]                 dut_ram_track;
  nwl_result_t [     LANES-1:0]                 dut_ram_stage2;
  logic        [INDEX_BITS-1:0]                 track_index;
  logic        [     LANES-1:0][INDEX_BITS-1:0] stage2_index;
  logic        [INDEX_BITS-2:0]                 track_addr;
  logic        [     LANES-1:0][INDEX_BITS-2:0] stage2_addr;
  logic        [     LANES-1:0]                 stage2_stored;
  logic                                         track_in_out;
  logic                                         track_in_skid;
  logic                                         skid_match;
  logic                                         track_in_bank;
  logic                                         track_in_ram;
  logic                                         track_stored;
  nwl_result_t [     LANES-1:0]                 res_seen;
  logic        [     LANES-1:0]                 m1_match;
  logic                                         m1_both_match;
  logic                                         bank_match;
  logic                                         ram_match;

  assign dut_turn         = u_dut.merge_ptr_r;
  assign dut_m1_valid     = u_dut.m1_valid_r;
  assign dut_m1_res       = u_dut.m1_res_r;
  assign dut_m1_lost      = u_dut.m1_lost_r;
  assign dut_m1_lost_both = u_dut.m1_lost_both_r;
  assign dut_carry        = u_dut.carry_r;
  assign dut_wr_ptr       = u_dut.wr_ptr_r;
  assign dut_head         = u_dut.head_r;
  assign dut_count        = u_dut.count_r;
  assign dut_unread       = u_dut.unread_r;
  assign dut_held         = u_dut.held_r;
  assign dut_skid_res     = u_dut.skid_res_r;
  assign dut_skid_valid   = u_dut.skid_valid_r;

  // Two results behind an output that loads
  always_comb begin
    behind_count = (LANE_BITS + 1)'(dut_skid) + (LANE_BITS + 1)'(dut_held);
    pair_ready   = (!res_valid[0] || i_res_ready) && (behind_count >= (LANE_BITS + 1)'(LANES));
  end

  // Result i sits in bank i[0] at address i / 2
  assign track_index = i_track[INDEX_BITS-1:0];
  assign track_addr  = track_index[INDEX_BITS-1:1];
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stage2_index[lane] = INDEX_BITS'(kept_ord_r + ORD_BITS'(lane));
    end
    for (int bank = 0; bank < LANES; bank++) begin
      stage2_addr[bank] = stage2_index[bank[0]^kept_ord_r[0]][INDEX_BITS-1:1];
    end
  end

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    assign dut_bank_out[bank]   = nwl_result_t'(u_dut.g_bank[bank].u_ram.o_rd_data);
    assign dut_ram_track[bank]  = nwl_result_t'(u_dut.g_bank[bank].u_ram.mem_r[track_addr]);
    assign dut_ram_stage2[bank] = nwl_result_t'(u_dut.g_bank[bank].u_ram.mem_r[stage2_addr[bank]]);
  end

  always_comb begin
    track_stored = track_left < pending;
    track_in_out = track_stored && (track_left < ORD_BITS'(shown_count));
    track_in_skid = track_stored && !track_in_out && (track_left < ORD_BITS'(ahead_count));
    track_in_bank = track_stored && !track_in_out && !track_in_skid
                  && (track_left < ORD_BITS'(ahead_count) + ORD_BITS'(dut_held));
    track_in_ram = track_stored && !track_in_out && !track_in_skid && !track_in_bank;
    skid_match = visible(dut_skid_res[track_left[0]^shown_count[0]]) == track_res_r;
    bank_match = visible(dut_bank_out[track_index[0]]) == track_res_r;
    ram_match = visible(dut_ram_track[track_index[0]]) == track_res_r;
    for (int lane = 0; lane < LANES; lane++) begin
      res_seen[lane] = visible(res[lane]);
      m1_match[lane] = (visible(dut_m1_res[lane]) == visible(stage1_res_r[lane])) &&
          (dut_m1_lost[lane] == gap_sum(stage1_res_r[lane].gap, '0, 2'd1));
      stage2_stored[lane] = !kept[lane] ||
          (visible(dut_ram_stage2[stage2_index[lane][0]]) == visible(kept_res[lane]));
    end
    m1_both_match = dut_m1_lost_both == gap_sum(stage1_res_r[0].gap, stage1_res_r[1].gap, 2'd2);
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

  // Result stream, first reset cycle included
  a_lane_order :
  assert property (@(posedge i_clk) init_r || !res_valid[1] || res_valid[0]);

  a_shown_kept :
  assert property (@(posedge i_clk) init_r || (ORD_BITS'(shown_count) <= pending));

  a_track_lane0 :
  assert property (@(posedge i_clk) init_r || reset_last_r || !res_valid[0] || (track_left != '0)
                   || (res_seen[0] == track_res_r));

  a_track_lane1 :
  assert property (@(posedge i_clk) init_r || reset_last_r || !res_valid[1]
                   || (track_left != ORD_BITS'(1))
                   || (res_seen[1] == track_res_r));

`ifdef FORMAL
  logic                       hold_r;
  logic                       pair_due_r;
  logic        [   LANES-1:0] last_valid_r;
  nwl_result_t [   LANES-1:0] last_res_r;

  fv_nwl_track_held #(
      .TRACK_BITS(ORD_BITS)
  ) u_track_held (
      .i_clk  (i_clk),
      .i_init (init_r),
      .i_track(i_track)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r     <= 1'b0;
      pair_due_r <= 1'b0;
    end else begin
      hold_r     <= (res_valid != '0) && !i_res_ready;
      pair_due_r <= pair_ready;
    end
    last_valid_r <= res_valid;
    last_res_r   <= res_seen;
  end

  // Inputs. Contexts that arrive in reset are discarded, and chain asserts
  // their order only while reset is high.
  f_engine_pair :
  assume property (@(posedge i_clk) !i_rst_n || !in_valid[1] || in_valid[0]);

  // The first reset cycle still shows the held pair, so it can be taken
  f_hold :
  assert property (@(posedge i_clk) init_r || !hold_r
                   || ((res_valid == last_valid_r) && (res_seen == last_res_r)));

  f_reset_low :
  assert property (@(posedge i_clk) init_r || !reset_last_r || (res_valid == '0));

  f_progress :
  assert property (@(posedge i_clk) !i_rst_n || (wait_r <= 2'(PROGRESS_LIMIT)));

  f_load_pair :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !pair_due_r || (res_valid == 2'b11));

  // Drops
  f_drop_range :
  assert property (@(posedge i_clk) !i_rst_n || (drop <= stage2_count));

  f_drop_room :
  assert property (@(posedge i_clk) !i_rst_n || (kept_count == room_count));

  f_no_drop_ready :
  assert property (@(posedge i_clk) !i_rst_n || !ready_always_r || (drop == '0));

  // Bookkeeping that makes the checks inductive
  f_turn :
  assert property (@(posedge i_clk) !i_rst_n || (dut_turn == turn_r));

  f_stage_order :
  assert property (@(posedge i_clk) !i_rst_n || ((!stage1_valid_r[1] || stage1_valid_r[0])
                   && (!stage2_valid_r[1] || stage2_valid_r[0])));

  f_m1_valid :
  assert property (@(posedge i_clk) !i_rst_n || (dut_m1_valid == stage1_valid_r));

  f_m1_lane0 :
  assert property (@(posedge i_clk) !i_rst_n || !stage1_valid_r[0] || m1_match[0]);

  f_m1_lane1 :
  assert property (@(posedge i_clk) !i_rst_n || !stage1_valid_r[1]
                   || (m1_match[1] && m1_both_match));

  f_carry :
  assert property (@(posedge i_clk) !i_rst_n || (dut_carry == carry_nxt));

  f_pointers :
  assert property (@(posedge i_clk) !i_rst_n || ((dut_wr_ptr == INDEX_BITS'(kept_ord_nxt))
                   && (dut_head == INDEX_BITS'(deliv_ord_r + ORD_BITS'(ahead_count)))
                   && (ORD_BITS'(dut_count) + ORD_BITS'(ahead_count) == in_flight)));

  f_skid :
  assert property (@(posedge i_clk) !i_rst_n || ((!dut_skid_valid[1] || dut_skid_valid[0])
                   && (!dut_skid_valid[0] || res_valid[0])
                   && (!ready_always_r || !dut_skid_valid[0])));

  f_count :
  assert property (@(posedge i_clk) !i_rst_n || ((dut_count <= COUNT_BITS'(DEPTH))
                   && (dut_unread <= dut_count) && (dut_held <= LANE_BITS'(LANES))
                   && (dut_count == dut_unread + COUNT_BITS'(dut_held))));

  f_wait_held :
  assert property (@(posedge i_clk) !i_rst_n || (wait_r == '0) || res_valid[0] || (pending == '0)
                   || (dut_held != '0));

  f_fill_ready :
  assert property (@(posedge i_clk) !i_rst_n || !ready_always_r
                   || (dut_count <= COUNT_BITS'(FILL_LIMIT)));

  f_stage2_ram :
  assert property (@(posedge i_clk) !i_rst_n || (stage2_stored == '1));

  f_track_skid :
  assert property (@(posedge i_clk) !i_rst_n || !track_in_skid || skid_match);

  f_track_bank :
  assert property (@(posedge i_clk) !i_rst_n || !track_in_bank || bank_match);

  f_track_ram :
  assert property (@(posedge i_clk) !i_rst_n || !track_in_ram || ram_match);

  // Reach
  c_track_lane1 :
  cover property (@(posedge i_clk) i_rst_n && res_valid[1] && i_res_ready
                  && (track_left == ORD_BITS'(1)));

  c_hold_pair :
  cover property (@(posedge i_clk) i_rst_n && hold_r && (res_valid == 2'b11) && i_res_ready
                  && (dut_held == LANE_BITS'(LANES)));

  c_skid_merge :
  cover property (@(posedge i_clk) i_rst_n && (dut_skid_valid == 2'b01) && (dut_held != '0)
                  && i_res_ready);

  c_skid_top_up :
  cover property (@(posedge i_clk) i_rst_n && hold_r && (dut_skid_valid == 2'b01)
                  && (dut_held != '0) && !i_res_ready);

  c_reset_pair :
  cover property (@(posedge i_clk) !init_r && !reset_last_r && !i_rst_n && (res_valid == 2'b11)
                  && i_res_ready && (track_left == ORD_BITS'(1)));
`else
  // Inputs
  a_engine_pair :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) in_valid[1] |-> in_valid[0]);

  // The first reset cycle still shows the held pair, so it can be taken
  a_hold :
  assert property (@(posedge i_clk) disable iff (reset_last_r)
    (i_rst_n && (res_valid != '0) && !i_res_ready) |=> $stable(
      {res_valid, res}
  ));

  a_reset_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reset_last_r |-> (res_valid == '0));

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((pending != '0) && !res_valid[0]) [* PROGRESS_LIMIT] |=> res_valid[0] || (pending == '0));

  a_load_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_ready |=> (res_valid == 2'b11));

  // Drops
  a_drop_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop <= stage2_count);

  a_drop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kept_count == room_count);

  a_no_drop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_always_r |-> (drop == '0));

  // Bookkeeping
  a_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_turn == turn_r);

  a_stage1_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage1_valid_r[1] |-> stage1_valid_r[0]);

  a_stage2_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage2_valid_r[1] |-> stage2_valid_r[0]);

  a_m1_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_m1_valid == stage1_valid_r);

  a_m1_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage1_valid_r[0] |-> m1_match[0]);

  a_m1_lane1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage1_valid_r[1] |-> (m1_match[1] && m1_both_match));

  a_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_carry == carry_nxt);

  a_wr_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_wr_ptr == INDEX_BITS'(kept_ord_nxt));

  a_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dut_head == INDEX_BITS'(deliv_ord_r + ORD_BITS'(ahead_count)));

  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ORD_BITS'(dut_count) + ORD_BITS'(ahead_count) == in_flight);

  a_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!dut_skid_valid[1] || dut_skid_valid[0]) && (!dut_skid_valid[0] || res_valid[0])
    && (!ready_always_r || !dut_skid_valid[0]));

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dut_count <= COUNT_BITS'(DEPTH)) && (dut_unread <= dut_count)
    && (dut_held <= LANE_BITS'(LANES)) && (dut_count == dut_unread + COUNT_BITS'(dut_held)));

  a_wait_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((wait_r != '0) && !res_valid[0] && (pending != '0)) |-> (dut_held != '0));

  a_fill_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_always_r |-> (dut_count <= COUNT_BITS'(FILL_LIMIT)));

  a_stage2_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage2_stored == '1);

  a_track_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_in_skid |-> skid_match);

  a_track_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_in_bank |-> bank_match);

  a_track_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_in_ram |-> ram_match);

  // Reach
  c_track_lane1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    res_valid[1] && i_res_ready && (track_left == ORD_BITS'(1)));

  c_hold_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ((res_valid == 2'b11) && !i_res_ready) ##1 (i_res_ready && (dut_held == LANE_BITS'(LANES))));

  c_skid_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (dut_skid_valid == 2'b01) && (dut_held != '0) && i_res_ready);

  // A drop needs a full FIFO, about 35 cycles from reset, which is beyond the
  // formal cover runs, so these are left to simulation.
  c_drop_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop == 2'd2);

  c_drop_younger :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (drop == 2'd1) && (stage2_valid_r == 2'b11));

  c_track_carried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) track_in_ram && track_carried_r);
`endif

endmodule
