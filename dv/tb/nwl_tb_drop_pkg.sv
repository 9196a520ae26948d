// =============================================================================
// nwl_tb_drop_pkg.sv : Window FIFO drop and packet accounting tests
// =============================================================================

package nwl_tb_drop_pkg;
  import nwl_pkg::*;
  import nwl_tb_pkg::*;
  import nwl_tb_regs_pkg::*;
  import nwl_tb_test_pkg::*;
  import nwl_tb_commit_pkg::*;
  import nwl_tb_ecc_pkg::*;

  // Burst shape
  localparam int WD_FILL_BEATS = (WFIFO_DEPTH - ENGINE_COUNT) / (MAX_STARTS - ENGINE_COUNT);
  localparam int WD_MIX_MIN = 8;
  localparam int WD_MIX_MAX = 30;
  localparam int WD_QUIET = 24;
  localparam int WD_TAIL = 8;
  localparam int WD_LEAD = 4;
  localparam int WD_PENDING_PCT = 25;
  localparam int WD_CUT_PCT = 8;
  localparam int WD_CARRY_MAX = 3;

  // Start counts of a mixed beat, cumulative percentages for 0 to 4 starts
  localparam int WD_STARTS_PCT[MAX_STARTS+1] = '{4, 10, 22, 40, 100};

  // Rounds of each test
  localparam int WD_LANE_ROUNDS = 40;
  localparam int WD_BP_ROUNDS = 40;
  localparam int WD_COMMIT_ROUNDS = 48;
  localparam int WD_LONG_ROUNDS = 150;

  // Receive timing of the Design Description: a window is read from the
  // window FIFO four cycles after the beat that completes it when nothing
  // waits ahead of it, and dispatch takes one cycle before the steps
  localparam int WD_RX_CYCLES = 4;
  localparam int WD_DISPATCH_CYCLES = 1;

  // A start is numbered in the cycle after its beat and a window is dropped
  // at its window FIFO write, and a counter counts an event within four
  // cycles, so a read includes the starts of beat S - 5 and the drops of
  // beat S - 8
  localparam int WD_EVENT_COUNTED = 4;
  localparam int WD_START_COUNTED = 1 + WD_EVENT_COUNTED;
  localparam int WD_DROP_COUNTED = WD_RX_CYCLES + WD_EVENT_COUNTED;

  // Margins of the testbench's own on INFLIGHT: a dropped packet has left
  // the count STAMP_LAG cycles after the beat of its drop, and a kept one
  // is counted until FLIGHT_EDGE cycles before it leaves the last step and
  // no longer FLIGHT_EDGE cycles after
  localparam int WD_DROP_LEAVE = STAMP_LAG;
  localparam int WD_FLIGHT_EDGE = 2;
  localparam bit [31:0] WD_INFLIGHT_FIELDS = 32'h01FF_01FF;
  localparam int WD_FIT_START = STAMP_LAG + 1;
  localparam int WD_FIT_DROP = WD_DROP_LEAVE + 1;
  localparam int WD_FIT_EXIT = 2 * WD_FLIGHT_EDGE + 1;

  // Strobe places against the planned drops of a burst
  localparam int WD_AT_DROP = 0;
  localparam int WD_AT_FIRST = 1;
  localparam int WD_AT_LAST = 2;
  localparam int WD_AT_PENDING = 3;
  localparam int WD_AT_ANY = 4;
  localparam int WD_PLACES = 5;

  typedef struct {
    longint beat;
    int     windows;
    int     drops;
    bit     pending_out;
  } wd_beat_plan_t;

  // ===========================================================================
  // Tests
  // ===========================================================================
  class nwl_drop_test extends nwl_ecc_test;
    // Burst generator: segments of the next beat taken by a continuing
    // packet, whether its window completes there, and an open packet that
    // the next start cuts
    int            carry;
    bit            carry_window;
    bit            open_cut;
    int            plan_backlog;
    wd_beat_plan_t plan[$];

    // Interrupt bits expected since the last clear
    longint        win_drops_clear;
    longint        breaks_clear;
    longint        res_drops_clear;

    // Reads under traffic
    longint        flight_reads;
    longint        flight_low_seen;
    longint        flight_both;

    // Lags of INFLIGHT that fit every read exactly: start to count, drop
    // beat to removal, and exit from the last step to removal
    bit            fit_on;
    bit            fit_bad[WD_FIT_START][WD_FIT_DROP][WD_FIT_EXIT];
    longint        counter_reads;
    longint        lag_seen  [2];
    longint        lag_unseen[2];

    // Strobes against the drops of the reference
    longint        strobes;
    longint        strobe_drop_beat;
    longint        strobe_drop_next;
    longint        strobe_pending_drop;
    longint        strobe_place[WD_PLACES];
    longint        commits;
    longint        reverts;
    longint        reverts_draining;
    longint        commits_in_use;
    int            version;
    bit            prepared;
    bit            revert_next;

    function new(virtual nwl_tb_if vif);
      super.new(vif);
      version = 1;
      lag_seen = '{1_000_000, 1_000_000};
      lag_unseen = '{-1, -1};
    endfunction

    virtual task run_extra(output bit found);
      found = 1;
      case (name)
        "wdrop_lanes": test_wdrop_lanes();
        "wdrop_bp": test_wdrop_bp();
        "wdrop_commit": test_wdrop_commit();
        "wdrop_long": test_wdrop_long();
        default: super.run_extra(found);
      endcase
    endtask

    // =========================================================================
    // Burst generator
    // =========================================================================
    function int pick_starts();
      int draw = int'(env.rng.below(100));
      for (int n = 0; n <= MAX_STARTS; n++) if (draw < WD_STARTS_PCT[n]) return n;
      return MAX_STARTS;
    endfunction

    function nwl_packet whole_packet(int segments);
      return packet(env.rng.range((segments - 1) * SEG_BYTES + 1, segments * SEG_BYTES));
    endfunction

    // One beat of up to four starts behind the packet carried from the beat
    // before. Fill beats hold four two-segment frames, so that four windows
    // complete in each. Returns the windows that complete in the beat.
    function int place_beat(longint beat, int starts, bit fill, bit plain = 0);
      longint base = beat * SEG_COUNT;
      int     first = carry;
      int     windows = carry_window ? 1 : 0;
      int     free_segs[$];
      int     picks[$];
      int     room;
      int     segments;
      int     limit;
      bit     cut_before = open_cut;
      bit     pending = 0;

      carry = 0;
      carry_window = 0;
      open_cut = 0;
      if (fill) begin
        for (int i = 0; i < MAX_STARTS; i++) seg.place_run(whole_packet(2), base + 2 * i);
        return windows + MAX_STARTS;
      end
      if (cut_before && starts == 0) starts = 1;
      if (starts > SEG_COUNT - first) starts = SEG_COUNT - first;
      if (cut_before && starts > 0) windows++;

      // Start segments drawn from the free ones, in order
      for (int s = first; s < SEG_COUNT; s++) free_segs.push_back(s);
      free_segs.shuffle();
      for (int i = 0; i < starts; i++) picks.push_back(free_segs[i]);
      picks.sort();

      foreach (picks[i]) begin
        room = (i + 1 < picks.size()) ? picks[i+1] - picks[i] : SEG_COUNT - picks[i];
        if (i + 1 < picks.size()) begin
          segments = env.rng.range(1, room);
          seg.place_run(whole_packet(segments), base + picks[i]);
          windows++;
        end else if (!plain && env.rng.percent(WD_PENDING_PCT)) begin
          // Last frame runs into the next beat, its window too when it
          // starts in segment 5 or later
          segments = room + env.rng.range(1, WD_CARRY_MAX);
          seg.place_run(whole_packet(segments), base + picks[i]);
          carry = segments - room;
          pending = (room < WIN_SEGS);
          carry_window = pending;
          if (!pending) windows++;
        end else if (!plain && env.rng.percent(WD_CUT_PCT)) begin
          // Open frame of one to three segments, cut by the next start
          limit = (room < WIN_SEGS - 1) ? room : WIN_SEGS - 1;
          segments = env.rng.range(1, limit);
          seg.place_run(packet(env.rng.range(segments * SEG_BYTES + 1, 400)), base + picks[i],
                        segments, 0);
          open_cut = 1;
        end else begin
          segments = env.rng.range(1, room);
          seg.place_run(whole_packet(segments), base + picks[i]);
          windows++;
        end
      end
      return windows;
    endfunction

    // The FIFO as the generator expects it, so that strobes can be placed on
    // planned drops. The checks use the receive reference alone.
    function void plan_beat(longint beat, int windows);
      wd_beat_plan_t entry;
      entry.beat = beat;
      entry.windows = windows;
      entry.drops = 0;
      entry.pending_out = carry_window;
      if (windows > MAX_STARTS) windows = MAX_STARTS;
      for (int i = 0; i < windows; i++) begin
        if (plan_backlog >= WFIFO_DEPTH) entry.drops++;
        else plan_backlog++;
      end
      plan_backlog = (plan_backlog > ENGINE_COUNT) ? plan_backlog - ENGINE_COUNT : 0;
      plan.push_back(entry);
    endfunction

    // Burst from an empty window FIFO: fill beats, then mixed beats, then a
    // beat that takes the carried packet. Returns its first beat.
    function longint place_burst(int mixed);
      longint first = seg.free_beat(env.cycle) + WD_LEAD;
      longint beat = first;
      plan.delete();
      plan_backlog = 0;
      carry = 0;
      carry_window = 0;
      open_cut = 0;
      for (int i = 0; i < WD_FILL_BEATS + 1; i++) begin
        plan_beat(beat, place_beat(beat, MAX_STARTS, 1));
        beat++;
      end
      for (int i = 0; i < mixed; i++) begin
        plan_beat(beat, place_beat(beat, pick_starts(), 0));
        beat++;
      end
      if (carry != 0 || open_cut) begin
        plan_beat(beat, place_beat(beat, 1, 0, 1));
        beat++;
      end
      return first;
    endfunction

    function longint burst_last();
      return plan[plan.size()-1].beat;
    endfunction

    task automatic wait_beat(longint beat);
      while (env.cycle < beat) env.wait_cycles(1);
    endtask

    // =========================================================================
    // Reads and their bounds
    // =========================================================================
    // INFLIGHT in the setup phase cycle t. A kept packet must be counted
    // from STAMP_LAG cycles after its start beat until it leaves the last
    // step, which is its completion beat plus its queue wait plus the
    // receive, dispatch and step cycles. A packet may be counted from its
    // start beat until it has left the last step or its result or a later
    // one was seen, or, when dropped, until WD_DROP_LEAVE after its drop.
    function void flight_bounds(longint t, output int low[2], output int high[2]);
      int keep = 0;
      low = '{0, 0};
      high = '{0, 0};
      foreach (rx.ledger[i]) begin
        nwl_flight_t flight = rx.ledger[i];
        longint exit_cycle = flight.exit_min + WD_RX_CYCLES + WD_DISPATCH_CYCLES;
        bit gone;
        if (flight.start_beat > t) continue;
        if (flight.kept && flight.start_beat + STAMP_LAG <= t &&
            exit_cycle > t + WD_FLIGHT_EDGE)
          low[flight.bank]++;
        gone = (sb.resolved_at.exists(flight.seq) && sb.resolved_at[flight.seq] < t) ||
            (flight.kept && exit_cycle + WD_FLIGHT_EDGE <= t) ||
            (!flight.kept && flight.done_beat + WD_DROP_LEAVE <= t);
        if (!gone) high[flight.bank]++;
        if (gone && i == keep) keep++;
      end
      // Packets gone for good leave the ledger
      for (int i = 0; i < keep; i++) begin
        void'(rx.ledger.pop_front());
      end
    endfunction

    task automatic flight_read(string what);
      nwl_apb_req req = new();
      int         low [2];
      int         high[2];
      int         count;
      req.write = 0;
      req.addr  = REG_INFLIGHT;
      apb.access(req);
      if (req.slverr) nwl_log::error($sformatf("%s: INFLIGHT read answered with PSLVERR", what));
      if ((req.rdata & ~WD_INFLIGHT_FIELDS) != 0)
        nwl_log::error($sformatf("%s: INFLIGHT %08h has reserved bits set", what, req.rdata));
      if (fit_on) flight_fit(req.setup_cycle, req.rdata);
      flight_bounds(req.setup_cycle, low, high);
      flight_reads++;
      for (int b = 0; b < BANK_COUNT; b++) begin
        count = b ? int'(req.rdata[24:16]) : int'(req.rdata[8:0]);
        if (count < low[b] || count > high[b])
          nwl_log::error($sformatf(
                         "%s: INFLIGHT bank %0d reads %0d in cycle %0d, expected %0d to %0d",
                         what, b, count, req.setup_cycle, low[b], high[b]));
        if (low[b] > 0) flight_low_seen++;
      end
      if (low[0] > 0 && low[1] > 0) flight_both++;
    endtask

    // Count of each bank for every set of lags, against one read
    function void flight_fit(longint t, bit [31:0] value);
      int count[WD_FIT_START][WD_FIT_DROP][WD_FIT_EXIT][2];
      foreach (count[a, b, c, d]) count[a][b][c][d] = 0;
      foreach (rx.ledger[i]) begin
        nwl_flight_t flight = rx.ledger[i];
        longint exit_cycle = flight.exit_min + WD_RX_CYCLES + WD_DISPATCH_CYCLES;
        for (int a = 0; a < WD_FIT_START; a++) begin
          if (flight.start_beat + a > t) continue;
          for (int b = 0; b < WD_FIT_DROP; b++)
            for (int c = 0; c < WD_FIT_EXIT; c++)
              if (flight.kept ? t < exit_cycle + c - WD_FLIGHT_EDGE : t < flight.done_beat + b)
                count[a][b][c][flight.bank]++;
        end
      end
      foreach (fit_bad[a, b, c])
        if (count[a][b][c][0] != int'(value[8:0]) || count[a][b][c][1] != int'(value[24:16]))
          fit_bad[a][b][c] = 1;
    endfunction

    // Range of each lag over the fitting sets, and the number of sets
    function string fit_text();
      int low [3] = '{WD_FIT_START, WD_FIT_DROP, WD_FIT_EXIT};
      int high[3] = '{-1, -1, -1};
      int sets = 0;
      foreach (fit_bad[a, b, c]) begin
        if (fit_bad[a][b][c]) continue;
        sets++;
        if (a < low[0]) low[0] = a;
        if (a > high[0]) high[0] = a;
        if (b < low[1]) low[1] = b;
        if (b > high[1]) high[1] = b;
        if (c < low[2]) low[2] = c;
        if (c > high[2]) high[2] = c;
      end
      if (sets == 0) return "none";
      return $sformatf("start=%0d..%0d drop=%0d..%0d exit=%0d..%0d sets=%0d", low[0], high[0],
                       low[1], high[1], low[2] - WD_FLIGHT_EDGE, high[2] - WD_FLIGHT_EDGE, sets);
    endfunction

    // Lag of a counter as the reads show it: the youngest event a read
    // included and the oldest it did not
    function void note_lag(int which, longint log_beats[$], longint value, longint setup);
      if (value > 0 && value <= log_beats.size() && setup - log_beats[value-1] < lag_seen[which])
        lag_seen[which] = setup - log_beats[value-1];
      if (value < log_beats.size() && log_beats[value] <= setup &&
          setup - log_beats[value] > lag_unseen[which])
        lag_unseen[which] = setup - log_beats[value];
    endfunction

    // CNT_WIN_DROP and CNT_STARTS under traffic: every event old enough to
    // have been counted and none after the setup phase
    task automatic counter_read(string what);
      nwl_apb_req req;
      bit [11:0]  addrs[2] = '{REG_CNT_WIN_DROP, REG_CNT_STARTS};
      longint     low;
      longint     high;
      foreach (addrs[i]) begin
        req = new();
        req.write = 0;
        req.addr = addrs[i];
        apb.access(req);
        if (addrs[i] == REG_CNT_WIN_DROP) begin
          low  = rx.drops_upto(req.setup_cycle - WD_DROP_COUNTED);
          high = rx.drops_upto(req.setup_cycle);
          note_lag(0, rx.drop_log, longint'(req.rdata), req.setup_cycle);
        end else begin
          low  = rx.starts_upto(req.setup_cycle - WD_START_COUNTED);
          high = rx.starts_upto(req.setup_cycle);
          note_lag(1, rx.start_log, longint'(req.rdata), req.setup_cycle);
        end
        if (req.slverr || longint'(req.rdata) < low || longint'(req.rdata) > high)
          nwl_log::error($sformatf("%s: %s reads %0d in cycle %0d, expected %0d to %0d", what,
                                   (addrs[i] == REG_CNT_WIN_DROP) ? "CNT_WIN_DROP" : "CNT_STARTS",
                                   req.rdata, req.setup_cycle, low, high));
      end
      counter_reads++;
    endtask

    // Every count of the receive path once the traffic has stopped and every
    // loss has shown in a gap, and the interrupt bits since the last clear
    task automatic quiet_checks(string what, bit clear = 1);
      bit [31:0] irq_expected;
      longint    res_drops = sb.lost_since_reset - rx.start_drops - rx.win_drops;
      bit [31:0] value;
      read_reg(REG_CNT_WIN_DROP, value);
      expect_equal({what, ": CNT_WIN_DROP"}, value, 32'(rx.win_drops));
      read_reg(REG_CNT_RES_DROP, value);
      expect_equal({what, ": CNT_RES_DROP"}, value, 32'(res_drops));
      check_counters(what);
      read_reg(REG_CNT_RESULTS, value);
      expect_equal({what, ": CNT_RESULTS"}, value, 32'(env.results_out));
      expect_reg(REG_INFLIGHT, 0, {what, ": INFLIGHT"});
      irq_expected = env.cref.irq;
      if (rx.win_drops != win_drops_clear) irq_expected |= IRQ_WIN_DROP;
      if (res_drops != res_drops_clear) irq_expected |= IRQ_RES_DROP;
      if (rx.rx_breaks + rx.start_drops != breaks_clear) irq_expected |= IRQ_RX_BREAK;
      if (rx.orphans != 0) irq_expected |= IRQ_ORPHAN;
      expect_reg(REG_IRQ_STATUS, irq_expected, {what, ": IRQ_STATUS"});
      if (clear) begin
        write_reg(REG_IRQ_STATUS, IRQ_ALL & ~IRQ_ORPHAN);
        win_drops_clear = rx.win_drops;
        res_drops_clear = res_drops;
        breaks_clear = rx.rx_breaks + rx.start_drops;
      end
    endtask

    // Closing checks: every counter and register of the run. The interrupt
    // bits are those since the last clear of the rounds.
    task automatic drop_end_checks();
      bit [31:0] irq_expected;
      quiet_checks("end", 0);
      wait_done();
      counter_checks();
      expect_reg(REG_STATUS, {31'h0, apb.parse_en} | STATUS_DONE, "STATUS");
      expect_reg(REG_EPOCH, {23'h0, env.cref.epoch[0], env.cref.epoch}, "EPOCH");
      expect_reg(REG_COMMIT_STATUS, {24'h0, env.cref.last_reason, env.cref.last_action,
                                     env.cref.last_accepted, env.cref.seen}, "COMMIT_STATUS");
      expect_reg(REG_COMMIT_SEQ, env.cref.commit_seq, "COMMIT_SEQ");
      expect_reg(REG_ECC_LOG, 0, "ECC_LOG");
      read_reg(REG_IRQ_STATUS, irq_expected);
      write_reg(REG_IRQ_ENABLE, IRQ_ALL);
      env.wait_cycles(2);
      if (env.vif.irq != (irq_expected != 0))
        nwl_log::error($sformatf("o_irq is %b with IRQ_STATUS %03h enabled", env.vif.irq,
                                 irq_expected));
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      env.wait_cycles(2);
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing");
      if (env.vif.irq) nwl_log::error("o_irq stays high after IRQ_STATUS was cleared");
      write_reg(REG_IRQ_ENABLE, 0);
      $display("counters: starts %0d start_drop %0d rx_break %0d win_drop %0d lost %0d",
               rx.starts, rx.start_drops, rx.rx_breaks, rx.win_drops, sb.lost_since_reset);
    endtask

    // Contract frames with ready high show the last losses in their gaps
    task automatic tail();
      nwl_ready_e mode = env.mon.mode;
      wait_sent();
      env.wait_cycles(WD_QUIET);
      env.mon.mode = READY_HIGH;
      profile(64, 128);
      traffic(WD_TAIL);
      for (int limit = 0; sb.pending.size() > 0 && limit < 20_000; limit++) env.wait_cycles(1);
      if (sb.pending.size() > 0)
        nwl_log::error($sformatf("%0d packets unaccounted after the burst", sb.pending.size()));
      env.wait_cycles(INFLIGHT_LAG);
      env.mon.mode = mode;
    endtask

    // =========================================================================
    // Common set-up and closing figures
    // =========================================================================
    task automatic drop_setup();
      start_program();
      allow_win_drop = 1;
      rx.wfifo_exact = 1;
      rx.ledger_on = 1;
      sb.track_resolve = 1;
      breaks_clear = 0;
      win_drops_clear = 0;
      res_drops_clear = 0;
    endtask

    function void lane_report(bit need_every);
      string text = "";
      for (int s = 0; s < SEG_COUNT; s++) text = {text, $sformatf(" %0d", rx.drops_by_seg[s])};
      $display("METRIC test=%s win_drops=%0d drops_by_start_segment=%s drops_by_lane=%0d,%0d,%0d,%0d full_beats_two_kept=%0d",
               name, rx.win_drops, text, rx.drops_by_lane[0], rx.drops_by_lane[1],
               rx.drops_by_lane[2], rx.drops_by_lane[3], rx.full_beats_kept);
      $display("METRIC test=%s fixed_latency=%0d-%0d queue_wait_max=%0d inflight_reads=%0d inflight_low_nonzero=%0d inflight_both_banks=%0d counter_reads=%0d",
               name, sb.fixed_min, sb.fixed_max, sb.wait_max, flight_reads, flight_low_seen,
               flight_both, counter_reads);
      $display("METRIC test=%s count_lag_win_drop=%0d-%0d count_lag_starts=%0d-%0d",
               name, lag_unseen[0] + 1, lag_seen[0], lag_unseen[1] + 1, lag_seen[1]);
      if (fit_on) $display("METRIC test=%s inflight_lags %s", name, fit_text());
      if (rx.win_drops == 0) nwl_log::error("no window was dropped at the window FIFO");
      if (!need_every) return;
      for (int s = 1; s < SEG_COUNT; s++)
        if (rx.drops_by_seg[s] == 0)
          nwl_log::error($sformatf("no window starting in segment %0d was dropped", s));
      for (int l = ENGINE_COUNT; l < MAX_STARTS; l++)
        if (rx.drops_by_lane[l] == 0)
          nwl_log::error($sformatf("no window was dropped as the %0d. of its beat", l + 1));
      if (rx.full_beats_kept == 0)
        nwl_log::error("no beat of two windows met a full window FIFO");
    endfunction

    // =========================================================================
    // Drops on every segment and write lane, ready high
    // =========================================================================
    task automatic test_wdrop_lanes();
      longint first;
      env.cycle_limit = 80_000 + 2_000 * WD_LANE_ROUNDS;
      drop_setup();
      sb.latency_check = 0;
      fit_on = 1;
      for (int round = 0; round < WD_LANE_ROUNDS; round++) begin
        first = place_burst(env.rng.range(WD_MIX_MIN, WD_MIX_MAX));
        while (env.cycle < burst_last() + WD_QUIET) begin
          if (env.rng.percent(50)) counter_read($sformatf("round %0d", round));
          else flight_read($sformatf("round %0d", round));
          env.wait_cycles(int'(env.rng.below(8)));
        end

        // INFLIGHT while the burst leaves the last step
        while (env.cycle < burst_last() + WD_QUIET + LATENCY_LIMIT) begin
          flight_read($sformatf("round %0d", round));
          env.wait_cycles(int'(env.rng.below(4)));
        end
        tail();
        quiet_checks($sformatf("round %0d", round));
      end
      drain();
      lane_report(1);
      if (sb.fixed_min != sb.fixed_max)
        nwl_log::error($sformatf("fixed latency part spreads from %0d to %0d cycles", sb.fixed_min,
                                 sb.fixed_max));
      drop_end_checks();
    endtask

    // =========================================================================
    // Window FIFO overflow under output backpressure
    // =========================================================================
    task automatic test_wdrop_bp();
      env.cycle_limit = 100_000 + 4_000 * WD_BP_ROUNDS;
      drop_setup();
      fit_on = 1;
      allow_res_drop = 1;
      sb.judge_drops = 1;
      sb.span_by_wait = 1;
      for (int round = 0; round < WD_BP_ROUNDS; round++) begin
        // Ready low from before the burst into its drops, or random
        if (round % 2 == 0) env.mon.set_stall(100, 900, 20, 200);
        else begin
          env.mon.mode = READY_RANDOM;
          env.mon.ready_pct = env.rng.range(20, 80);
        end
        void'(place_burst(env.rng.range(WD_MIX_MIN, WD_MIX_MAX)));
        while (env.cycle < burst_last() + WD_QUIET) begin
          if (env.rng.percent(50)) counter_read($sformatf("round %0d", round));
          else flight_read($sformatf("round %0d", round));
          env.wait_cycles(int'(env.rng.below(8)));
        end
        // Results wait behind the stall, then the tail shows every loss
        env.wait_cycles(int'(env.rng.below(600)));
        tail();
        quiet_checks($sformatf("round %0d", round));
      end
      drain();
      lane_report(0);
      $display("METRIC test=%s gaps_with_receive_drops=%0d gaps_with_both_drops=%0d res_drops=%0d",
               name, sb.gaps_receive, sb.gaps_mixed,
               sb.lost_since_reset - rx.start_drops - rx.win_drops);
      if (sb.gaps_mixed == 0)
        nwl_log::error("no gap covered both a window FIFO drop and a result FIFO drop");
      if (sb.lost_since_reset - rx.start_drops - rx.win_drops == 0)
        nwl_log::error("no result was dropped at the result FIFO");
      drop_end_checks();
    endtask

    // =========================================================================
    // Strobes in the beats of drops
    // =========================================================================
    // Next action: REVERT to bank 0, whose image is never rewritten, or a
    // COMMIT of bank 1 with a new version stamp of the tunnel program. The
    // first round commits the standard program to bank 0.
    task automatic arm_next(output bit is_revert);
      bit [31:0] status;
      bit [31:0] crc;
      longint    took;
      bit        met;
      int        bank = int'(env.cref.shadow());
      is_revert = revert_next;
      if (is_revert) begin
        arm(CACT_REVERT, 0);
        return;
      end
      if (!prepared) begin
        stamp_next(bank, version, 0, took, met);
        version = (version % NWL_VERSION_LAST) + 1;
      end
      run_check(status, crc);
      if (!status[2]) nwl_log::error($sformatf("bank %0d fails the check", bank));
      arm(CACT_COMMIT, crc);
    endtask

    // Shadow bank rewritten once the old epoch has completed its windows,
    // unless the next round reverts to it
    task automatic prepare_next();
      longint took;
      bit     met;
      int     bank;
      while (env.cycle <= env.cref.strobe_cycle + WAIT_LIMIT + 1) env.wait_cycles(1);
      wait_done();
      bank = int'(env.cref.shadow());
      revert_next = env.cref.committed[bank] && (bank == 0 || env.rng.percent(20));
      if (!revert_next) begin
        stamp_next(bank, version, 1, took, met);
        version = (version % NWL_VERSION_LAST) + 1;
      end
      prepared = !revert_next;
    endtask

    // Strobe beat for a place: a planned drop beat, the first or last of
    // them, a beat whose window completes in the next beat among drops, or
    // anywhere around the burst
    function longint strobe_beat(int place, longint first);
      longint picks[$];
      case (place)
        WD_AT_DROP: foreach (plan[i]) if (plan[i].drops > 0) picks.push_back(plan[i].beat);
        WD_AT_FIRST: foreach (plan[i]) if (plan[i].drops > 0 && picks.size() == 0)
            picks.push_back(plan[i].beat);
        WD_AT_LAST: for (int i = plan.size() - 1; i >= 0; i--)
            if (plan[i].drops > 0 && picks.size() == 0) picks.push_back(plan[i].beat);
        WD_AT_PENDING:
        for (int i = 0; i + 1 < plan.size(); i++)
          if (plan[i].pending_out && plan[i+1].drops > 0) picks.push_back(plan[i].beat);
        default: ;
      endcase
      if (picks.size() == 0)
        return first + env.rng.range(-DROP_EDGE, int'(burst_last() - first) + WD_FILL_BEATS);
      return picks[env.rng.below(picks.size())];
    endfunction

    // Strobe by i_commit in a chosen beat, INFLIGHT and counters read until
    // then and through the drain
    task automatic strobe_round(string what, int place, longint first, bit is_revert,
                                bit second_ok);
      longint target = strobe_beat(place, first);
      longint second_at;
      longint drains_before;
      bit     second_revert;
      bit [31:0] crc = 0;
      bit [31:0] value;

      if (target < env.cycle + 4) target = env.cycle + 4;
      apb.commit_at = target;
      while (env.cycle < target - 4) begin
        if (env.rng.percent(60)) flight_read(what);
        else counter_read(what);
      end
      wait_beat(target + 1);
      if (env.cref.strobe_cycle != target)
        nwl_log::error($sformatf("%s: strobe planned for cycle %0d came in %0d", what, target,
                                 env.cref.strobe_cycle));
      expect_commit(1, REASON_NONE);
      strobes++;
      strobe_place[place]++;
      if (is_revert) reverts++;
      else commits++;

      // A second strobe in the drain, also on a drop beat where there is one
      if (second_ok && env.rng.percent(35)) begin
        second_revert = env.rng.percent(50);
        second_at = target + env.rng.range(DROP_SECOND_MIN, DROP_SECOND_MAX);
        foreach (plan[i])
          if (plan[i].drops > 0 && plan[i].beat >= target + DROP_SECOND_MIN &&
              plan[i].beat <= target + DROP_SECOND_MAX && env.rng.percent(30))
            second_at = plan[i].beat;
        drains_before = env.cref.drains;
        if (second_revert) arm(CACT_REVERT, 0);
        else begin
          read_reg(REG_COMMIT_CRC, crc);
          arm(CACT_COMMIT, crc);
        end
        if (second_at < env.cycle + 2) second_at = env.cycle + 2;
        apb.commit_at = second_at;
        while (env.cycle < second_at - 4) flight_read(what);
        wait_beat(second_at + 1);
        if (env.cref.drains == drains_before) begin
          if (second_revert) begin
            expect_commit(1, REASON_NONE);
            reverts_draining++;
            reverts++;
            strobes++;
          end else begin
            expect_commit(0, REASON_BANK_IN_USE);
            commits_in_use++;
          end
        end else begin
          read_reg(REG_COMMIT_STATUS, value);
          if (value[1]) strobes++;
        end
      end

      // Reads through the drain
      for (int limit = 0; env.cref.draining && limit < DONE_WAIT_LIMIT; limit++) begin
        if (env.rng.percent(70)) flight_read(what);
        else counter_read(what);
      end
    endtask

    // Strobe beats checked against the drops the reference found
    function void strobe_note(longint beat);
      bit here = rx.drop_beats.exists(beat);
      bit next = rx.drop_beats.exists(beat + 1);
      if (here) strobe_drop_beat++;
      if (next) strobe_drop_next++;
    endfunction

    task automatic commit_setup();
      string second;
      if (!$value$plusargs("PROG2=%s", second)) begin
        nwl_log::error("no second program given (+PROG2)");
        return;
      end
      drop_setup();
      wait_done();
      if (nwl_model_load_bank(int'(env.cref.shadow()), second) != 0)
        nwl_log::error($sformatf("program %s could not be loaded by the model", second));
      rx.count_sensitive = 1;
      revert_next = 0;
      prepared = 0;
    endtask

    function void commit_report();
      $display("METRIC test=%s strobes=%0d commits=%0d reverts=%0d reverts_draining=%0d commits_in_use=%0d",
               name, strobes, commits, reverts, reverts_draining, commits_in_use);
      $display("METRIC test=%s strobe_in_drop_beat=%0d strobe_before_drop_beat=%0d places=%0d,%0d,%0d,%0d,%0d drain=%0d-%0d",
               name, strobe_drop_beat, strobe_drop_next, strobe_place[0], strobe_place[1],
               strobe_place[2], strobe_place[3], strobe_place[4], env.cref.drain_min,
               env.cref.drain_max);
      $display("METRIC test=%s parsed=%0d bank_sensitive=%0d", name, rx.parsed, rx.sensitive);
      if (strobe_drop_beat == 0 || strobe_drop_next == 0)
        nwl_log::error("no strobe fell in a beat with drops or in the beat before one");
      if (reverts_draining == 0 || commits_in_use == 0)
        nwl_log::error("no REVERT accepted or COMMIT refused during a drain");
      if (rx.sensitive * 100 < rx.parsed * DROP_SENSITIVE_PCT)
        nwl_log::error($sformatf("only %0d of %0d parsed results depend on the bank",
                                 rx.sensitive, rx.parsed));
    endfunction

    task automatic test_wdrop_commit();
      longint first;
      longint strobes_before;
      int     place;
      bit     is_revert;
      env.cycle_limit = 100_000 + 3_000 * WD_COMMIT_ROUNDS;
      commit_setup();
      for (int round = 0; round < WD_COMMIT_ROUNDS; round++) begin
        string what = $sformatf("round %0d", round);
        place = round % WD_PLACES;
        arm_next(is_revert);
        first = place_burst(env.rng.range(WD_MIX_MIN, WD_MIX_MAX));
        strobes_before = env.cref.strobes;
        strobe_round(what, place, first, is_revert, 1);
        strobe_note(env.cref.strobe_cycle);
        if (env.cref.strobes == strobes_before) nwl_log::error($sformatf("%s: no strobe", what));
        prepare_next();
        tail();
        quiet_checks(what);
      end
      drain();
      lane_report(0);
      commit_report();
      if (strobe_place[WD_AT_PENDING] == 0) nwl_log::error("no strobe before a pending window");
      drop_end_checks();
    endtask

    // =========================================================================
    // Long run: bursts, contract traffic, stalls, commits and reads
    // =========================================================================
    task automatic test_wdrop_long();
      longint first;
      int     choice;
      bit     is_revert;
      env.cycle_limit = 200_000 + 3_000 * WD_LONG_ROUNDS;
      commit_setup();
      allow_res_drop = 1;
      sb.judge_drops = 1;
      sb.span_by_wait = 1;
      for (int round = 0; round < WD_LONG_ROUNDS; round++) begin
        string what = $sformatf("round %0d", round);
        case (int'(env.rng.below(4)))
          0: env.mon.mode = READY_HIGH;
          1: begin
            env.mon.mode = READY_RANDOM;
            env.mon.ready_pct = env.rng.range(30, 95);
          end
          default: env.mon.set_stall(env.rng.range(5, 100), env.rng.range(100, 1000),
                                     env.rng.range(5, 50), env.rng.range(50, 400));
        endcase
        choice = int'(env.rng.below(10));
        if (choice < 3) begin
          // Contract traffic of random sizes with reads under it
          profile(64, 600);
          seg.small_pct = 20;
          seg.idle_pct = 5;
          seg.pending += env.rng.range(50, 400);
          while (seg.busy(env.cycle)) begin
            if (env.rng.percent(50)) flight_read(what);
            else counter_read(what);
            env.wait_cycles(int'(env.rng.below(20)));
          end
        end else begin
          if (choice < 7) arm_next(is_revert);
          first = place_burst(env.rng.range(WD_MIX_MIN, WD_MIX_MAX));
          if (choice < 7) begin
            strobe_round(what, int'(env.rng.below(WD_PLACES)), first, is_revert, 1);
            strobe_note(env.cref.strobe_cycle);
            prepare_next();
          end
          while (env.cycle < burst_last() + WD_QUIET) begin
            if (env.rng.percent(50)) flight_read(what);
            else counter_read(what);
            env.wait_cycles(int'(env.rng.below(12)));
          end
        end
        if (round % 10 == 9) begin
          tail();
          quiet_checks(what);
        end
      end
      env.mon.mode = READY_HIGH;
      drain();
      lane_report(1);
      commit_report();
      drop_end_checks();
    endtask
  endclass

endpackage
