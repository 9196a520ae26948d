// =============================================================================
// nwl_tb_multi_pkg.sv : Commit rounds across several parser instances
// =============================================================================

package nwl_tb_multi_pkg;
  import nwl_pkg::*;
  import nwl_tb_pkg::*;
  import nwl_tb_regs_pkg::*;
  import nwl_tb_test_pkg::*;
  import nwl_tb_commit_pkg::*;

  import "DPI-C" function int nwl_model_context(input int index);

  localparam int VIEW_SKEW_PS = 10;
  localparam int INSTANCES_MAX = 8;
  localparam int MULTI_ROUNDS = 120;
  localparam int FOUR_START_EVERY = 10;
  localparam int REVERT_PCT = 12;
  localparam int MIXED_PCT = 15;
  localparam int DRAIN_REVERT_PCT = 10;
  localparam int DRAIN_COMMIT_PCT = 5;
  localparam int REWRITE_PCT = 90;
  localparam int REWRITE_MAX = 4;
  localparam int ROUND_GAP_MAX = 200;
  localparam int SEQ_WATCH_LIMIT = 1000;
  localparam int SENSITIVE_SHARE = 10;
  localparam int FOUR_START_PACKETS = 7;
  localparam int FOUR_START_OLD = 5;

  // Refusal planted in one instance of a mixed round
  typedef enum int {
    FAULT_NONE,
    FAULT_UNARMED,
    FAULT_CHECK,
    FAULT_CRC
  } nwl_fault_e;

  // Per-instance steps that the chip runs on every instance at once
  typedef enum int {
    OP_LOAD_FIRST,
    OP_START,
    OP_PREPARE,
    OP_AFTER_STROBE,
    OP_ARM_REVERT,
    OP_ARM_COMMIT_AGAIN,
    OP_RECOMMIT,
    OP_PROBE,
    OP_PAUSE,
    OP_FOUR_START_CHECK,
    OP_FINISH
  } nwl_op_e;

  // ===========================================================================
  // One instance: its own traffic, APB port, model context and scoring
  // ===========================================================================
  class nwl_multi_unit extends nwl_commit_test;
    int                         id;
    string                      scope_text;
    virtual nwl_tb_chip_if      chip;

    // Plan and expectation of the next strobe
    nwl_fault_e                 fault;
    bit                         expect_accept;
    int                         expect_reason;
    bit        [EPOCH_BITS-1:0] epoch_before;
    bit                         shadow_bad;
    int                         version_of_bank [BANK_COUNT];

    // Traffic profile
    bit                         long_mix;
    bit                         line_check;
    real                        frame_mean;
    longint                     paused_beats;
    longint                     pause_from;
    longint                     extra_starts;

    // First result of each new epoch against COMMIT_SEQ
    bit        [EPOCH_BITS-1:0] want_epoch      [int unsigned];
    int unsigned                last_seq;
    bit        [EPOCH_BITS-1:0] last_epoch;
    bit                         last_valid;
    longint                     seq_checks;

    // Four starts in the strobe beat
    int unsigned                four_first_seq;
    longint                     four_beat;

    // Figures
    bit                         unprobed;
    longint                     took;
    longint                     probes;
    longint                     writable_max;
    longint                     writable_sum;
    longint                     illegal;
    longint                     restored;

    function new(virtual nwl_tb_if vif, virtual nwl_tb_chip_if chip_bus, int index);
      super.new(vif);
      id = index;
      chip = chip_bus;
      scope_text = $sformatf("instance %0d: ", id);
      seed = seed * 16 + 32'(index);
      make_env(vif);
      foreach (version_of_bank[b]) version_of_bank[b] = -1;
    endfunction

    // Model context and log scope of this instance. Called on entry of every
    // task that reaches the model; the cycle loop calls it before the other
    // threads of the instance wake.
    function void select();
      if (nwl_model_context(id) != 0)
        nwl_log::error($sformatf("model context %0d cannot be selected", id));
      nwl_log::scope = scope_text;
    endfunction

    // =========================================================================
    // Cycle loop and monitors
    // =========================================================================
    task automatic run_slots();
      forever begin
        @(negedge env.vif.clk);
        env.cycle++;
        select();
        nwl_log::cycle = env.cycle;
        env.step_drive();
        #(SETTLE_PS);
        select();
        env.step_sample();
        if (env.vif.commit !== chip.commit)
          nwl_log::error($sformatf("strobe seen by the reference %b, chip i_commit %b",
                                   env.vif.commit, chip.commit));
        #(TEST_PHASE_PS - SETTLE_PS - 1);
        select();
      end
    endtask

    // The result with sequence number COMMIT_SEQ carries the new epoch and
    // the one before it another epoch
    task automatic watch_seq();
      forever begin
        @(negedge env.vif.clk);
        #((SETTLE_PS + TEST_PHASE_PS) / 2);
        if (env.vif.rst_n && env.vif.res_ready) begin
          for (int lane = 0; lane < 2; lane++) begin
            if (env.vif.res_valid[lane]) begin
              int unsigned seq = env.vif.res[lane].seq;
              bit [EPOCH_BITS-1:0] epoch = env.vif.res[lane].epoch;
              if (want_epoch.exists(seq)) begin
                nwl_log::scope = scope_text;
                if (epoch != want_epoch[seq])
                  nwl_log::error($sformatf("result seq %0d = COMMIT_SEQ carries epoch %0d, expected %0d",
                                           seq, epoch, want_epoch[seq]));
                if (seq != 0 && (!last_valid || last_seq != seq - 1 || last_epoch == epoch))
                  nwl_log::error($sformatf(
                                 "result before COMMIT_SEQ %0d: seq %0d epoch %0d, expected seq %0d in an older epoch",
                                 seq, last_seq, last_epoch, seq - 1));
                want_epoch.delete(seq);
                seq_checks++;
              end
              last_seq = seq;
              last_epoch = epoch;
              last_valid = 1;
            end
          end
        end
      end
    endtask

    // =========================================================================
    // Traffic
    // =========================================================================
    function void set_profile();
      line_check = 1;
      case (id % INSTANCES_MAX)
        0, 6: begin
          profile(64, 64);
          frame_mean = 64.0;
        end
        1, 4: begin
          profile(65, 65);
          frame_mean = 65.0;
        end
        2: begin
          profile(LONG_LEN_MIN, LONG_LEN_MAX);
          seg.short_pct = LONG_SHORT_PCT;
          seg.short_len = LONG_SHORT_LEN;
          seg.gen.tunnel_pct = LONG_TUNNEL_PCT;
          long_mix = 1;
          frame_mean = (LONG_SHORT_PCT * LONG_SHORT_LEN +
                        (100 - LONG_SHORT_PCT) * (LONG_LEN_MIN + LONG_LEN_MAX) / 2.0) / 100.0;
        end
        3: begin
          profile(64, 400);
          seg.align = SEG_COUNT;
          line_check = 0;
        end
        5: begin
          profile(64, 1518);
          seg.small_pct = 10;
          seg.idle_pct = 5;
          line_check = 0;
        end
        default: begin
          profile(64, 600);
          seg.idle_pct = 5;
          seg.garbage = 1;
          line_check = 0;
        end
      endcase
    endfunction

    // Offered start rate with the pauses of the four-start rounds taken out
    function void rate_check();
      longint span = rx.last_start_beat - rx.first_start_beat - paused_beats;
      real    rate = real'(rx.starts_total - 1 - extra_starts) / real'(span);
      real    target = 156.25 / (frame_mean + FRAME_OVERHEAD);
      $display("METRIC test=%s instance=%0d start_rate=%0.4f line_rate=%0.4f checked=%0d", name,
               id, rate, line_check ? target : 0.0, line_check);
      if (line_check && rate < 0.995 * target)
        nwl_log::error($sformatf("offered %0.4f starts per beat, line rate is %0.4f", rate, target));
    endfunction

    // =========================================================================
    // Steps of a round
    // =========================================================================
    // Whole program into the shadow bank, checked and armed
    task automatic load_first();
      bit [31:0] status;
      bit [31:0] crc;
      int        bank;
      select();
      bank = int'(env.cref.shadow());
      load_bank(program_path, bank);
      run_check(status, crc);
      if (!status[2]) nwl_log::error($sformatf("program %s fails the check", program_path));
      arm(CACT_COMMIT, crc);
      expect_accept = 1;
      expect_reason = REASON_NONE;
      epoch_before = env.cref.epoch;
    endtask

    // After the first commit: its drain probed, parsing on, the other bank
    // loaded, traffic on
    task automatic start();
      select();
      probe();
      enable();
      wait_done();
      load_bank(program_path, int'(env.cref.shadow()));
      sb.latency_check = 1;
      rx.count_sensitive = 1;
      set_profile();
      seg.pending = 1_000_000_000;
    endtask

    // Rewrite, version stamp, check and arm COMMIT, with the planned fault
    task automatic prepare(int version);
      bit [31:0] status;
      bit [31:0] crc;
      int        bank;
      int        entries;
      bit        legal = (fault != FAULT_CHECK);
      bit        rewrite;
      int        count;
      bit        pass;
      select();
      bank = int'(env.cref.shadow());
      epoch_before = env.cref.epoch;

      // Back to a legal image after a failed check: the active bank's entries
      if (shadow_bad && !long_mix) begin
        if (nwl_model_copy_bank(bank, 1 - bank) != 0) nwl_log::error("model bank copy failed");
        copy_entries(bank, 1 - bank, entries);
        restored += entries;
      end
      shadow_bad = 0;

      rewrite = !legal || env.rng.percent(long_mix ? LONG_REWRITE_PCT : REWRITE_PCT);
      count = (rewrite && legal) ? env.rng.range(1, long_mix ? LONG_REWRITE_MAX : REWRITE_MAX) : 1;
      rewrite_stamp(bank, rewrite, count, legal, version, long_mix, illegal, entries);
      version_of_bank[bank] = version;

      run_check(status, crc);
      pass = status[2];
      if (pass != legal)
        nwl_log::error($sformatf("check of a %0s image: PASS %0d", legal ? "legal" : "illegal",
                                 pass));
      shadow_bad = !pass;
      case (fault)
        FAULT_UNARMED: begin
          write_reg(REG_COMMIT_CRC, nwl_model_crc(bank));
          expect_reason = REASON_NOT_ARMED;
        end
        FAULT_CHECK: begin
          arm(CACT_COMMIT, nwl_model_crc(bank));
          expect_reason = REASON_CHECK_FAILED;
        end
        FAULT_CRC: begin
          arm(CACT_COMMIT, ~nwl_model_crc(bank));
          expect_reason = REASON_CRC_MISMATCH;
        end
        default: begin
          arm(CACT_COMMIT, nwl_model_crc(bank));
          expect_reason = REASON_NONE;
        end
      endcase
      expect_accept = (expect_reason == REASON_NONE);
    endtask

    // REVERT armed on an instance that took the last strobe, nothing on one
    // that refused it
    task automatic arm_revert(bit only_accepted);
      select();
      epoch_before = env.cref.epoch;
      if (only_accepted && !env.cref.last_accepted) begin
        expect_accept = 0;
        expect_reason = REASON_NOT_ARMED;
        return;
      end
      arm(CACT_REVERT, 0);
      expect_accept = 1;
      expect_reason = REASON_NONE;
    endtask

    // COMMIT armed again while the old bank drains, so it is refused
    task automatic arm_commit_again();
      select();
      epoch_before = env.cref.epoch;
      arm(CACT_COMMIT, nwl_model_crc(int'(env.cref.shadow())));
      expect_accept = 0;
      expect_reason = REASON_BANK_IN_USE;
    endtask

    // Recovery forward: an instance that refused fixes its cause and arms
    // COMMIT of the version the others took, the others arm nothing
    task automatic recommit(int version);
      bit [31:0] status;
      bit [31:0] crc;
      int        bank;
      int        entries;
      select();
      bank = int'(env.cref.shadow());
      epoch_before = env.cref.epoch;
      if (env.cref.last_accepted) begin
        probe();
        expect_accept = 0;
        expect_reason = REASON_NOT_ARMED;
        return;
      end
      if (shadow_bad) begin
        if (nwl_model_copy_bank(bank, 1 - bank) != 0) nwl_log::error("model bank copy failed");
        copy_entries(bank, 1 - bank, entries);
        restored += entries;
        if (nwl_model_version(bank, version) < 0)
          nwl_log::error($sformatf("model version stamp %0d failed", version));
        write_list(bank, entries);
        version_of_bank[bank] = version;
        run_check(status, crc);
        if (!status[2]) nwl_log::error("restored image fails the check");
        shadow_bad = 0;
      end
      arm(CACT_COMMIT, nwl_model_crc(bank));
      expect_accept = 1;
      expect_reason = REASON_NONE;
    endtask

    // Outcome of the strobe of the given cycle: COMMIT_STATUS, EPOCH and, when
    // accepted, COMMIT_SEQ, whose result must be the first of the new epoch
    task automatic after_strobe(longint strobe_cycle);
      bit [31:0]           value;
      bit [EPOCH_BITS-1:0] epoch_expected = epoch_before + EPOCH_BITS'(expect_accept);
      select();
      if (env.cref.strobe_now_cycle != strobe_cycle)
        nwl_log::error($sformatf("reference saw no strobe in cycle %0d", strobe_cycle));
      if (env.cref.last_accepted != expect_accept ||
          (!expect_accept && int'(env.cref.last_reason) != expect_reason))
        nwl_log::error($sformatf("reference predicts accepted %0d reason %0d, plan %0d reason %0d",
                                 env.cref.last_accepted, env.cref.last_reason, expect_accept,
                                 expect_reason));
      expect_commit(expect_accept, expect_reason);
      read_reg(REG_EPOCH, value);
      if (value[EPOCH_BITS-1:0] != epoch_expected)
        nwl_log::error($sformatf("EPOCH %0d after the strobe, %0d before it, accepted %0d",
                                 value[EPOCH_BITS-1:0], epoch_before, expect_accept));
      if (expect_accept) begin
        unprobed = 1;
        read_reg(REG_COMMIT_SEQ, value);
        want_epoch[value] = env.cref.epoch;
      end
    endtask

    // CMD reads of the shadow bank until one is accepted, measured from the
    // last accepted strobe
    task automatic probe();
      select();
      if (!unprobed) return;
      unprobed = 0;
      probe_writable(took);
      if (took < 0) return;
      probes++;
      writable_sum += took;
      if (took > writable_max) writable_max = took;
    endtask

    // Traffic held until the bus is free, for a beat placed by the chip
    task automatic pause();
      select();
      seg.pending = 0;
      wait_sent();
      pause_from = env.cycle;
    endtask

    // Four starts in the strobe beat: five packets keep the old epoch
    function void place_four(longint beat, bit [EPOCH_BITS-1:0] epoch);
      nwl_seg_list_t positions = four_start_positions(beat);
      four_first_seq = rx.next_seq;
      four_beat = beat;
      foreach (positions[i]) begin
        seg.place_run(packet(64), positions[i]);
        epoch_of_seq[four_first_seq+i] = (i < FOUR_START_OLD) ? int'(epoch) : (int'(epoch) + 1) % (2 ** EPOCH_BITS);
      end
      extra_starts += FOUR_START_PACKETS;
    endfunction

    task automatic four_start_check();
      select();
      expect_equal("starts in the strobe beat", trace_starts[int'(four_beat%TRACE_CYCLES)], 4);
      expect_reg(REG_COMMIT_SEQ, four_first_seq + FOUR_START_OLD, "COMMIT_SEQ after four starts");
      paused_beats += env.cycle - pause_from;
      seg.pending = 1_000_000_000;
    endtask

    task automatic finish_unit();
      select();
      seg.pending = 0;
      finish();
      if (want_epoch.num() != 0)
        nwl_log::error($sformatf("%0d results at COMMIT_SEQ were not delivered", want_epoch.num()));
      rate_check();
      $display("METRIC test=%s instance=%0d packets=%0d results=%0d lost=%0d lat_min=%0d lat_max=%0d",
               name, id, rx.starts_total, sb.results, sb.lost + sb.lost_reset, sb.latency_min,
               sb.latency_max);
      $display("METRIC test=%s instance=%0d strobes=%0d accepted=%0d epoch=%0d checks=%0d seq_checks=%0d",
               name, id, env.cref.strobes, env.cref.accepted_count, env.cref.epoch,
               env.cref.checks, seq_checks);
      $display("METRIC test=%s instance=%0d drains=%0d done_low_min=%0d done_low_max=%0d writable_probes=%0d writable_max=%0d",
               name, id, env.cref.drains, env.cref.drain_min, env.cref.drain_max, probes,
               writable_max);
      $display("METRIC test=%s instance=%0d parsed=%0d bank_sensitive=%0d illegal_rewrites=%0d restored_entries=%0d",
               name, id, rx.parsed, rx.sensitive, illegal, restored);
    endtask

    task automatic do_op(nwl_op_e op, int version, longint cycle);
      case (op)
        OP_LOAD_FIRST:       load_first();
        OP_START:            start();
        OP_PREPARE:          prepare(version);
        OP_AFTER_STROBE:     after_strobe(cycle);
        OP_ARM_REVERT:       arm_revert(version != 0);
        OP_ARM_COMMIT_AGAIN: arm_commit_again();
        OP_RECOMMIT:         recommit(version);
        OP_PROBE:            probe();
        OP_PAUSE:            pause();
        OP_FOUR_START_CHECK: four_start_check();
        default:             finish_unit();
      endcase
    endtask
  endclass

  // ===========================================================================
  // Chip: one strobe for every instance, rounds gated by the AND of done
  // ===========================================================================
  class nwl_multi_test;
    virtual nwl_tb_chip_if chip;
    nwl_multi_unit         units           [$];
    nwl_rng                rng;
    string                 name;
    int unsigned           seed;
    int                    rounds;
    longint                cycle;
    longint                strobe_at;
    int                    busy;
    int                    version;

    // Figures
    longint                commit_rounds;
    longint                revert_rounds;
    longint                drain_reverts;
    longint                drain_commits;
    longint                mixed_rounds;
    longint                recover_reverts;
    longint                recover_commits;
    longint                four_start_rounds;
    longint                fault_count     [4];
    longint                chip_strobes;
    longint                done_max;
    longint                version_checks;

    function new(virtual nwl_tb_chip_if chip_bus);
      chip = chip_bus;
      seed = 1;
      rounds = MULTI_ROUNDS;
      if (!$value$plusargs("TEST=%s", name)) name = "multi";
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("ROUNDS=%d", rounds));
      rng = new({32'h4E57_4D00, seed});
      strobe_at = -1;
    endfunction

    function void add_unit(virtual nwl_tb_if vif);
      nwl_multi_unit unit;
      if (units.size() >= INSTANCES_MAX) begin
        nwl_log::error($sformatf("at most %0d instances", INSTANCES_MAX));
        return;
      end
      unit = new(vif, chip, units.size());
      units.push_back(unit);
    endfunction

    // =========================================================================
    // Timing
    // =========================================================================
    task automatic chip_loop();
      forever begin
        @(negedge chip.clk);
        cycle++;
        chip.commit = (cycle == strobe_at);
      end
    endtask

    task automatic wait_cycles(int count);
      repeat (count) @(negedge chip.clk);
      #(TEST_PHASE_PS);
    endtask

    // Runs the step on every instance at once and returns when all are done
    task automatic all(nwl_op_e op, int version_arg = 0, longint cycle_arg = 0);
      busy = units.size();
      foreach (units[i]) begin
        automatic int k = i;
        fork
          begin
            units[k].do_op(op, version_arg, cycle_arg);
            busy--;
          end
        join_none
      end
      while (busy > 0) wait_cycles(1);
      nwl_log::scope = "";
    endtask

    // i_commit high in the given cycle on every instance, and the reference
    // of every instance told of it
    task automatic strobe(longint at);
      nwl_log::scope = "";
      if (at <= cycle) begin
        nwl_log::error($sformatf("strobe cycle %0d already passed", at));
        return;
      end
      strobe_at = at;
      foreach (units[i]) units[i].apb.commit_at = at;
      while (cycle < at) wait_cycles(1);
      chip_strobes++;
    endtask

    // Chip-level drain: the AND of o_commit_done high again
    task automatic wait_done_all(longint from);
      int limit = 0;
      while (!chip.done_all && limit < 4 * DRAIN_LIMIT) begin
        wait_cycles(1);
        limit++;
      end
      nwl_log::scope = "";
      if (!chip.done_all) nwl_log::error("AND of o_commit_done stays low");
      if (from >= 0 && cycle - from > done_max) done_max = cycle - from;
    endtask

    // Strobe, outcome on every instance and the drain at chip level
    task automatic strobe_round(bit probe_after);
      longint at = cycle + 2;
      strobe(at);
      all(OP_AFTER_STROBE, 0, at);
      if (probe_after) begin
        all(OP_PROBE);
        wait_done_all(at);
      end
    endtask

    // Every instance parses one table version: that of its active bank
    function void versions_agree(string what);
      int first = units[0].version_of_bank[units[0].env.cref.active()];
      nwl_log::scope = "";
      foreach (units[i]) begin
        int active_version = units[i].version_of_bank[units[i].env.cref.active()];
        if (active_version != first)
          nwl_log::error($sformatf("%s: instance %0d parses version %0d, instance 0 version %0d",
                                   what, i, active_version, first));
      end
      version_checks++;
    endfunction

    function bit all_can_revert();
      foreach (units[i]) if (!units[i].env.cref.committed[units[i].env.cref.shadow()]) return 0;
      return 1;
    endfunction

    function void next_version();
      version = (version % NWL_VERSION_LAST) + 1;
    endfunction

    // =========================================================================
    // Rounds
    // =========================================================================
    task automatic commit_round();
      foreach (units[i]) units[i].fault = FAULT_NONE;
      next_version();
      all(OP_PREPARE, version);
      commit_rounds++;

      // At times REVERT, or a refused COMMIT, while the old banks drain
      if (rng.percent(DRAIN_COMMIT_PCT)) begin
        strobe_round(0);
        all(OP_ARM_COMMIT_AGAIN);
        drain_commits++;
      end
      if (rng.percent(DRAIN_REVERT_PCT)) begin
        strobe_round(0);
        all(OP_ARM_REVERT);
        drain_reverts++;
        nwl_log::scope = "";
        foreach (units[i])
        if (!units[i].env.cref.draining)
          nwl_log::error($sformatf("instance %0d no longer drains before the REVERT", i));
      end
      strobe_round(1);
      versions_agree("after the round");
    endtask

    task automatic revert_round();
      all(OP_ARM_REVERT);
      strobe_round(1);
      revert_rounds++;
      versions_agree("after the REVERT");
    endtask

    // One to three instances refuse, the others accept. The chip then
    // reverts the others or recommits the refusing ones.
    task automatic mixed_round();
      int faults = (units.size() > 3) ? 3 : units.size() - 1;
      int first_kind = int'(rng.below(3));
      int picked[$];
      foreach (units[i]) units[i].fault = FAULT_NONE;
      while (picked.size() < faults) begin
        int k = int'(rng.below(units.size()));
        bit taken = 0;
        foreach (picked[j]) if (picked[j] == k) taken = 1;
        if (!taken) picked.push_back(k);
      end
      foreach (picked[j]) begin
        nwl_fault_e kind = nwl_fault_e'(FAULT_UNARMED + (first_kind + j) % 3);
        units[picked[j]].fault = kind;
        fault_count[kind]++;
      end
      next_version();
      all(OP_PREPARE, version);
      strobe_round(0);
      mixed_rounds++;

      if (rng.percent(50)) begin
        all(OP_ARM_REVERT, 1);
        strobe_round(1);
        recover_reverts++;
      end else begin
        all(OP_RECOMMIT, version);
        strobe_round(1);
        recover_commits++;
      end
      versions_agree("after the recovery");
    endtask

    // Traffic held on every instance, then one beat of four starts on every
    // instance, with the strobe in that beat
    task automatic four_start_round();
      longint beat = 0;
      foreach (units[i]) units[i].fault = FAULT_NONE;
      next_version();
      all(OP_PREPARE, version);
      all(OP_PAUSE);
      foreach (units[i]) begin
        longint unit_beat = units[i].base_segment() / SEG_COUNT + 4;
        if (unit_beat > beat) beat = unit_beat;
      end
      foreach (units[i]) units[i].place_four(beat, units[i].env.cref.epoch);
      strobe(beat);
      all(OP_AFTER_STROBE, 0, beat);
      all(OP_FOUR_START_CHECK);
      all(OP_PROBE);
      wait_done_all(beat);
      four_start_rounds++;
      versions_agree("after the four-start round");
    endtask

    // =========================================================================
    // Entry
    // =========================================================================
    task run();
      string program_path = units.size() != 0 ? units[0].program_path : "";
      $display("test %s seed %0d instances %0d rounds %0d program %s", name, seed, units.size(),
               rounds, program_path);
      if (units.size() < 2) nwl_log::error("the test needs two instances or more");
      fork
        chip_loop();
      join_none
      foreach (units[i]) begin
        automatic int k = i;
        units[k].env.cycle_limit = 400_000 + 3_000 * rounds;
        units[k].env.reset_window(0, 10);
        fork
          units[k].run_slots();
          units[k].trace_ports();
          units[k].watch_seq();
        join_none
      end
      wait_cycles(12);

      // First program on every instance through one strobe
      all(OP_LOAD_FIRST);
      strobe_round(0);
      wait_done_all(-1);
      all(OP_START);
      wait_cycles(200);

      for (int round = 0; round < rounds; round++) begin
        int choice = int'(rng.below(100));
        wait_done_all(-1);
        wait_cycles(int'(rng.below(ROUND_GAP_MAX)));
        if (round % FOUR_START_EVERY == FOUR_START_EVERY / 2) four_start_round();
        else if (choice < REVERT_PCT && all_can_revert()) revert_round();
        else if (choice < REVERT_PCT + MIXED_PCT) mixed_round();
        else commit_round();
      end

      all(OP_FINISH);
      report();
    endtask

    function void report();
      longint results = 0;
      longint lost = 0;
      longint lat_min = -1;
      longint lat_max = -1;
      longint writable_max = 0;
      longint probes = 0;
      longint parsed = 0;
      longint differ = 0;
      longint seq_checks = 0;
      nwl_log::scope = "";
      foreach (units[i]) begin
        nwl_scoreboard board = units[i].sb;
        results += board.results;
        lost += board.lost + board.lost_reset;
        if (lat_min < 0 || board.latency_min < lat_min) lat_min = board.latency_min;
        if (board.latency_max > lat_max) lat_max = board.latency_max;
        if (units[i].writable_max > writable_max) writable_max = units[i].writable_max;
        probes += units[i].probes;
        parsed += units[i].rx.parsed;
        differ += units[i].rx.sensitive;
        seq_checks += units[i].seq_checks;
      end
      $display("METRIC test=%s instances=%0d rounds=%0d commit_rounds=%0d revert_rounds=%0d mixed_rounds=%0d four_start_rounds=%0d",
               name, units.size(), rounds, commit_rounds, revert_rounds, mixed_rounds,
               four_start_rounds);
      $display("METRIC test=%s drain_reverts=%0d drain_commits=%0d recover_reverts=%0d recover_commits=%0d not_armed=%0d check_failed=%0d crc_mismatch=%0d",
               name, drain_reverts, drain_commits, recover_reverts, recover_commits,
               fault_count[FAULT_UNARMED], fault_count[FAULT_CHECK], fault_count[FAULT_CRC]);
      $display("METRIC test=%s strobes=%0d results=%0d lost=%0d lat_min=%0d lat_max=%0d seq_checks=%0d version_checks=%0d",
               name, chip_strobes, results, lost, lat_min, lat_max, seq_checks, version_checks);
      $display("METRIC test=%s writable_probes=%0d writable_max=%0d done_all_max=%0d limit=%0d",
               name, probes, writable_max, done_max, DRAIN_LIMIT);
      $display("METRIC test=%s parsed=%0d bank_sensitive=%0d", name, parsed, differ);
      if (writable_max > DRAIN_LIMIT)
        nwl_log::error($sformatf("a shadow bank writable %0d cycles after a strobe, limit %0d",
                                 writable_max, DRAIN_LIMIT));
      if (done_max > DRAIN_LIMIT)
        nwl_log::error($sformatf("AND of o_commit_done high %0d cycles after a strobe, limit %0d",
                                 done_max, DRAIN_LIMIT));
      if (lost != 0) nwl_log::error($sformatf("%0d results lost", lost));
      if (differ * SENSITIVE_SHARE < parsed)
        nwl_log::error($sformatf("only %0d of %0d parsed results depend on the bank", differ,
                                 parsed));
      if (mixed_rounds == 0 || recover_reverts == 0 || recover_commits == 0 ||
          drain_reverts == 0 || four_start_rounds == 0)
        nwl_log::error("a round kind was not run");
      if (nwl_log::errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED: %0d errors", nwl_log::errors);
        $fatal(1, "test %s failed", name);
      end
    endfunction
  endclass

endpackage
