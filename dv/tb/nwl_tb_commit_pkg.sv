// =============================================================================
// nwl_tb_commit_pkg.sv : Table replacement tests
// =============================================================================

package nwl_tb_commit_pkg;
  import nwl_pkg::*;
  import nwl_tb_pkg::*;
  import nwl_tb_regs_pkg::*;
  import nwl_tb_test_pkg::*;

  // CHECK_STATUS bits
  localparam bit [31:0] CHECK_BIT_BUSY = 32'h1;
  localparam bit [31:0] CHECK_BIT_DONE = 32'h2;

  // Event bits of table replacement
  localparam bit [31:0] IRQ_COMMIT_BITS = IRQ_TBL_ERR | IRQ_COMMIT_REFUSED | IRQ_DRAIN_DONE |
      IRQ_CHECK_DONE;

  // Port start entry 3, the entry that the access tests write
  localparam int PROBE_PORT = 3;
  localparam bit [31:0] PORT_ENTRY_MASK = 32'h1FFF;

  // i_commit in the setup or the access cycle of an APB transfer
  localparam int PIN_NONE = 0;
  localparam int PIN_SETUP = 1;
  localparam int PIN_ACCESS = 2;

  // Port entry whose writes find the end of a drain in the stamp lag test
  localparam int LAG_PORT = 5;

  // CMD table codes, entry widths and wait states of an accepted CMD write
  localparam int CMD_TABLE_UCODE = 0;
  localparam int CMD_TABLE_TRAN = 1;
  localparam int CMD_TABLE_PORT = 2;
  localparam int UCODE_ENTRY_BITS = 384;
  localparam int TRAN_ENTRY_BITS = 87;
  localparam int PORT_ENTRY_BITS = 13;
  localparam int CMD_WAITS_SHORT = 1;
  localparam int CMD_WAITS_STEP_READ = 4;

  // Reset length after the late CMD writes
  localparam int LATE_RESET_CYCLES = 4;

  localparam int DONE_WAIT_LIMIT = 4000;
  localparam int CHECK_WAIT_LIMIT = 2 * CHECK_CYCLES;
  localparam int TRACE_CYCLES = 1 << 16;
  localparam int ROUNDS = 6;

  typedef longint nwl_seg_list_t[$];

  // ===========================================================================
  // Directed tests of check, commit, revert and drain
  // ===========================================================================
  class nwl_commit_test extends nwl_test;
    string  second_path;
    int     rule_expected;
    int     step_expected;
    int     index_expected;

    // Port values of every cycle, taken after the testbench has sampled them
    bit     trace_done                 [TRACE_CYCLES];
    bit     trace_irq                  [TRACE_CYCLES];
    bit     trace_ready                [TRACE_CYCLES];
    bit     trace_valid                [TRACE_CYCLES];
    byte    trace_starts               [TRACE_CYCLES];
    bit     trace_running;

    // Epoch that given sequence numbers must carry
    int     epoch_of_seq[int unsigned];
    longint epochs_checked;

    function new(virtual nwl_tb_if vif);
      super.new(vif);
      if (!$value$plusargs("PROG2=%s", second_path)) second_path = "";
      if (!$value$plusargs("RULE=%d", rule_expected)) rule_expected = -1;
      if (!$value$plusargs("STEP=%d", step_expected)) step_expected = 0;
      if (!$value$plusargs("INDEX=%d", index_expected)) index_expected = 0;
    endfunction

    virtual task run_extra(output bit found);
      found = 1;
      if (!trace_running) begin
        trace_running = 1;
        fork
          trace_ports();
        join_none
      end
      case (name)
        "commit_four_starts": test_four_starts(0);
        "commit_pending": test_four_starts(1);
        "commit_revert_drain": test_revert_drain();
        "commit_check_busy": test_check_busy();
        "commit_check_race": test_check_race();
        "commit_cmd_race": test_cmd_race();
        "commit_pin_local": test_pin_local();
        "commit_refusals": test_refusals();
        "commit_rule_reach", "commit_rule_extract", "commit_rule_copy", "commit_rule_key",
            "commit_rule_opcode", "commit_rule_source", "commit_rule_action", "commit_copy63":
        test_rule();
        "commit_access_bank": test_access_bank();
        "commit_ready_low": test_ready_low();
        "commit_reset_drain": test_reset_mid(0);
        "commit_reset_check": test_reset_mid(1);
        "commit_irq": test_irq();
        "commit_cmd_busy": test_cmd_busy();
        "commit_lag_write": test_lag_write();
        default: found = 0;
      endcase
    endtask

    // =========================================================================
    // Port trace and result epochs
    // =========================================================================
    // Runs between the sample and the test phase of every cycle, so the values
    // are those of the cycle whose test phase follows.
    task automatic trace_ports();
      forever begin
        int index;
        @(negedge env.vif.clk);
        #((SETTLE_PS + TEST_PHASE_PS) / 2);
        index = int'(env.cycle % TRACE_CYCLES);
        trace_done[index]   = env.vif.commit_done;
        trace_irq[index]    = env.vif.irq;
        trace_ready[index]  = env.vif.res_ready;
        trace_valid[index]  = env.vif.res_valid != 0;
        trace_starts[index] = byte'($countones(env.vif.seg_valid & env.vif.seg_start));
        if (env.vif.rst_n && env.vif.res_ready) begin
          for (int lane = 0; lane < 2; lane++) begin
            if (env.vif.res_valid[lane] && epoch_of_seq.exists(env.vif.res[lane].seq)) begin
              int unsigned seq = env.vif.res[lane].seq;
              if (int'(env.vif.res[lane].epoch) != epoch_of_seq[seq])
                nwl_log::error($sformatf(
                               "seq %0d carries epoch %0d, expected %0d",
                               seq,
                               env.vif.res[lane].epoch,
                               epoch_of_seq[seq]
                               ));
              epoch_of_seq.delete(seq);
              epochs_checked++;
            end
          end
        end
      end
    endtask

    function bit done_at(longint cycle);
      return trace_done[int'(cycle%TRACE_CYCLES)];
    endfunction

    function bit irq_at(longint cycle);
      return trace_irq[int'(cycle%TRACE_CYCLES)];
    endfunction

    // Every listed result must have been seen
    function void epochs_all_seen(string what);
      if (epoch_of_seq.num() != 0)
        nwl_log::error(
            $sformatf(
            "%s: %0d results with an expected epoch were not delivered", what, epoch_of_seq.num()));
    endfunction

    // =========================================================================
    // Cycle-exact stimulus
    // =========================================================================
    // Returns at the test phase of the cycle before the given one, so that a
    // request queued now is driven in that cycle
    task automatic before_cycle(longint cycle, string what);
      if (env.cycle > cycle - 1) begin
        nwl_log::error($sformatf("%s: cycle %0d already passed", what, cycle));
        return;
      end
      while (env.cycle < cycle - 1) env.wait_cycles(1);
    endtask

    // i_commit high in the given cycle
    task automatic pin_at(longint cycle);
      before_cycle(cycle, "i_commit");
      apb.commit_pulse = 1;
      env.wait_cycles(1);
    endtask

    // APB transfer with its setup phase in the given cycle, and i_commit
    // in its setup or first access cycle
    task automatic apb_at(nwl_apb_req req, longint setup, int pin);
      if (apb.queue.size() != 0 || (apb.current != null && !apb.current.done))
        nwl_log::error("APB driver busy before a timed transfer");
      before_cycle(setup, "APB setup phase");
      if (pin == PIN_SETUP) apb.commit_pulse = 1;
      req.commit = (pin == PIN_ACCESS);
      apb.access(req);
    endtask

    // Start segments of seven packets, four of them in the given beat
    function nwl_seg_list_t four_start_positions(longint beat);
      return '{
          (beat - 1) * SEG_COUNT + 2,
          beat * SEG_COUNT,
          beat * SEG_COUNT + 2,
          beat * SEG_COUNT + 4,
          beat * SEG_COUNT + 6,
          (beat + 1) * SEG_COUNT,
          (beat + 1) * SEG_COUNT + 2
      };
    endfunction

    // Local strobe in the cycle after the given setup cycle
    task automatic local_strobe_at(longint setup);
      nwl_apb_req req = apb_req(1, REG_COMMIT_CTRL, COMMIT_STROBE);
      apb_at(req, setup, PIN_NONE);
      if (req.slverr) nwl_log::error("COMMIT_CTRL strobe write answered with PSLVERR");
    endtask

    // =========================================================================
    // Register helpers
    // =========================================================================
    function bit [31:0] commit_word(bit accepted, int action, int reason);
      return 32'h1 | (32'(accepted) << 1) | (32'(action) << 2) | (32'(reason) << 4);
    endfunction

    function bit [31:0] check_word(bit pass, int bank, int rule, int step, int index);
      return CHECK_BIT_DONE | (32'(pass) << 2) | (32'(bank) << 3) | (32'(rule) << 4) |
          (32'(step) << 8) | (32'(index) << 12);
    endfunction

    task automatic read_epoch(output int epoch, output int bank);
      bit [31:0] value;
      read_reg(REG_EPOCH, value);
      epoch = int'(value[7:0]);
      bank  = int'(value[8]);
    endtask

    task automatic shadow_bank(output int bank);
      int epoch;
      read_epoch(epoch, bank);
      bank = 1 - bank;
    endtask

    task automatic expect_status(bit [31:0] value, string what);
      expect_reg(REG_COMMIT_STATUS, value, {what, ": COMMIT_STATUS"});
      expect_reg(REG_COMMIT_CTRL, 0, {what, ": COMMIT_CTRL after the strobe"});
    endtask

    task automatic expect_epoch(int epoch, int bank, string what);
      expect_reg(REG_EPOCH, 32'(epoch & 8'hFF) | (32'(bank) << 8), {what, ": EPOCH"});
    endtask

    task automatic arm_action(int action, bit [31:0] crc);
      write_reg(REG_COMMIT_CRC, crc);
      write_reg(REG_COMMIT_CTRL, 32'(action));
    endtask

    task automatic wait_commit_done(string what);
      int limit = 0;
      while (!env.vif.commit_done && limit < DONE_WAIT_LIMIT) begin
        env.wait_cycles(1);
        limit++;
      end
      if (!env.vif.commit_done)
        nwl_log::error($sformatf("%s: o_commit_done still low after %0d cycles", what, limit));
    endtask

    // o_commit_done falls in the cycle after an accepted strobe
    task automatic wait_drain(longint strobe, string what);
      while (env.cycle < strobe + 1) env.wait_cycles(1);
      wait_commit_done(what);
    endtask

    task automatic wait_check(string what);
      bit [31:0] value = CHECK_BIT_BUSY;
      int        limit = 0;
      while ((value & CHECK_BIT_BUSY) != 0 && limit < CHECK_WAIT_LIMIT) begin
        read_reg(REG_CHECK_STATUS, value);
        limit++;
      end
      if ((value & CHECK_BIT_BUSY) != 0) nwl_log::error({what, ": check still busy"});
    endtask

    // Table access to port entry PROBE_PORT through CMD
    function bit [31:0] port_cmd(int bank, bit write);
      return 32'h2 | (32'(bank) << 2) | (32'(write) << 3) | (32'(PROBE_PORT) << 8);
    endfunction

    task automatic port_read(int bank, output bit [31:0] entry);
      write_reg(REG_CMD, port_cmd(bank, 0));
      read_reg(REG_DATA0, entry);
      entry &= PORT_ENTRY_MASK;
    endtask

    // Check of the shadow bank, scored against the model
    task automatic check_shadow(string what, bit pass_expected);
      bit [31:0] status;
      bit [31:0] crc;
      run_check(status, crc);
      if (status[2] != pass_expected)
        nwl_log::error($sformatf(
                       "%s: CHECK_STATUS %08h, PASS expected %0d", what, status, pass_expected));
    endtask

    // COMMIT of the shadow bank, which holds a checked image
    task automatic commit_shadow(string what, int pin);
      int shadow;
      int epoch;
      int active;
      read_epoch(epoch, active);
      shadow = 1 - active;
      arm_action(CACT_COMMIT, nwl_model_crc(shadow));
      if (pin != 0) pin_at(env.cycle + 2);
      else local_strobe_at(env.cycle + 1);
      expect_status(commit_word(1, CACT_COMMIT, REASON_NONE), what);
      expect_epoch(epoch + 1, shadow, what);
    endtask

    // Bank 1 holds the first program and bank 0 the second. Both are checked
    // and committed, bank 0 is active and nothing drains.
    task automatic two_banks();
      if (second_path == "") nwl_log::error("no second program given (+PROG2)");
      commit_program(program_path);
      wait_commit_done("first commit");
      commit_program(second_path);
      wait_commit_done("second commit");
      expect_reg(REG_BANK_STATUS, 32'h0000_007A, "BANK_STATUS with both banks committed");
    endtask

    // Both banks loaded, parsing on and the latency checked
    task automatic two_banks_enabled();
      env.cycle_limit = 200_000;
      two_banks();
      enable();
      sb.latency_check = 1;
    endtask

    task automatic run_traffic(int size_low, int size_high);
      profile(size_low, size_high);
      seg.pending = 1_000_000;
    endtask

    task automatic stop_traffic();
      seg.pending = 0;
      wait_sent();
      wait_results();
    endtask

    // Trailing packets, then the counters and registers against the
    // references
    task automatic finish();
      drain();
      epochs_all_seen("end of test");
      expect_equal("results lost outside reset", sb.lost, 0);
      end_checks();
      $display("METRIC test=%s epochs_checked=%0d", name, epochs_checked);
    endtask

    // =========================================================================
    // Strobe in a beat of four starts, and with a window pending from the
    // beat before (segments 5 to 7)
    // =========================================================================
    task automatic test_four_starts(bit pending);
      int          epoch;
      int          active;
      longint      beat;
      longint      strobe_beat;
      longint      base;
      int          old_count;
      int          total;
      int          pending_len;
      int unsigned first_seq;
      two_banks_enabled();

      for (int round = 0; round < 2 * ROUNDS; round++) begin
        bit local_strobe = round[0];
        longint positions[$];
        int shadow;
        run_traffic(64, 64);
        env.wait_cycles(env.rng.range(200, 400));
        stop_traffic();
        wait_commit_done("before the strobe");
        read_epoch(epoch, active);
        shadow = 1 - active;
        arm_action(CACT_COMMIT, nwl_model_crc(shadow));

        // Packets placed a few beats ahead, sequence numbers follow placement
        base = base_segment();
        beat = base / SEG_COUNT + 4;
        first_seq = rx.next_seq;
        positions.delete();
        if (!pending) begin
          positions = four_start_positions(beat);
          strobe_beat = beat;
          old_count = 5;
        end else begin
          // A start in segment 5, 6 or 7 whose window completes in the next beat
          int pend_seg = 5 + round % 3;
          positions = '{
              (beat - 1) * SEG_COUNT + pend_seg,
              beat * SEG_COUNT + 1,
              beat * SEG_COUNT + 3,
              beat * SEG_COUNT + 5,
              beat * SEG_COUNT + 7,
              (beat + 1) * SEG_COUNT + 1,
              (beat + 1) * SEG_COUNT + 3
          };
          // The pending packet ends one segment into the next beat. Rounds 2
          // and 3 of every four strobe in the pending start's beat.
          pending_len = SEG_BYTES * (SEG_COUNT + 1 - pend_seg);
          strobe_beat = (round % 4 < 2) ? beat : beat - 1;
          old_count = (strobe_beat == beat) ? 5 : 1;
        end
        total = positions.size();
        foreach (positions[i]) begin
          int len = (pending && i == 0) ? pending_len : 64;
          seg.place_run(packet(len), positions[i]);
        end
        for (int i = 0; i < total; i++)
        epoch_of_seq[first_seq+i] = (i < old_count) ? (epoch & 8'hFF) : ((epoch + 1) & 8'hFF);

        if (local_strobe) local_strobe_at(strobe_beat - 1);
        else pin_at(strobe_beat);
        expect_equal("starts in the strobe beat", trace_starts[int'(strobe_beat%TRACE_CYCLES)],
                     (strobe_beat == beat) ? 4 : 1);
        wait_sent();
        wait_results();
        expect_status(commit_word(1, CACT_COMMIT, REASON_NONE), "strobe in a beat of starts");
        expect_epoch(epoch + 1, shadow, "strobe in a beat of starts");
        expect_reg(REG_COMMIT_SEQ, first_seq + old_count, "COMMIT_SEQ");
        epochs_all_seen($sformatf("round %0d", round));
      end
      finish();
    endtask

    // =========================================================================
    // REVERT accepted and COMMIT refused while the old bank drains
    // =========================================================================
    task automatic test_revert_drain();
      int     epoch;
      int     active;
      longint strobe;
      two_banks_enabled();
      run_traffic(64, 256);
      for (int round = 0; round < ROUNDS; round++) begin
        bit pin = round[0];
        env.wait_cycles(env.rng.range(100, 300));
        wait_commit_done("before the commit");
        read_epoch(epoch, active);
        commit_shadow("commit before the drain", pin);
        epoch++;
        active = 1 - active;

        // The bank left active drains, so COMMIT of it is refused
        arm_action(CACT_COMMIT, nwl_model_crc(1 - active));
        strobe = env.cycle + 2;
        if (pin) pin_at(strobe);
        else local_strobe_at(strobe - 1);
        if (done_at(strobe)) nwl_log::error("o_commit_done high at the COMMIT strobe, no drain");
        expect_status(commit_word(0, CACT_COMMIT, REASON_BANK_IN_USE), "COMMIT during the drain");
        expect_epoch(epoch, active, "COMMIT during the drain");

        // REVERT is accepted in the same drain
        arm_action(CACT_REVERT, 0);
        strobe = env.cycle + 2;
        if (pin) pin_at(strobe);
        else local_strobe_at(strobe - 1);
        if (done_at(strobe)) nwl_log::error("o_commit_done high at the REVERT strobe, no drain");
        expect_status(commit_word(1, CACT_REVERT, REASON_NONE), "REVERT during the drain");
        expect_epoch(epoch + 1, 1 - active, "REVERT during the drain");
      end
      seg.pending = 0;
      finish();
    endtask

    // =========================================================================
    // Strobes while a check runs
    // =========================================================================
    task automatic test_check_busy();
      int            epoch;
      int            active;
      int            shadow;
      bit     [31:0] value;
      bit            slverr;
      longint        start;
      two_banks_enabled();
      run_traffic(64, 128);
      for (int round = 0; round < 2; round++) begin
        bit pin = round[0];
        env.wait_cycles(100);
        wait_commit_done("before the check");
        read_epoch(epoch, active);
        shadow = 1 - active;
        start  = env.cycle + 2;
        apb_at(apb_req(1, REG_CHECK_CTRL, CHECK_START), start, PIN_NONE);

        // COMMIT, REVERT and no action, each strobed while the check runs
        arm_action(CACT_COMMIT, nwl_model_crc(shadow));
        if (pin) pin_at(env.cycle + 2);
        else local_strobe_at(env.cycle + 1);
        expect_status(commit_word(0, CACT_COMMIT, REASON_ACCESS_BUSY), "COMMIT during a check");
        arm_action(CACT_REVERT, 0);
        if (pin) pin_at(env.cycle + 2);
        else local_strobe_at(env.cycle + 1);
        expect_status(commit_word(0, CACT_REVERT, REASON_ACCESS_BUSY), "REVERT during a check");
        if (pin) pin_at(env.cycle + 2);
        else local_strobe_at(env.cycle + 1);
        expect_status(commit_word(0, CACT_NONE, REASON_NOT_ARMED), "no action during a check");
        expect_epoch(epoch, active, "strobes during a check");

        // Table access and a second start are refused while it runs
        apb.write(REG_CMD, port_cmd(shadow, 0), slverr);
        if (!slverr) nwl_log::error("CMD read of the shadow bank accepted during a check");
        apb.write(REG_CHECK_CTRL, CHECK_START, slverr);
        if (!slverr) nwl_log::error("check start accepted while a check runs");
        read_reg(REG_STATUS, value);
        if ((value & STATUS_CHECK_BUSY) == 0)
          nwl_log::error($sformatf("STATUS %08h without CHECK_BUSY inside the check", value));
        if (env.cycle >= start + 1 + CHECK_CYCLES)
          nwl_log::error("strobes of the test fell outside the check");

        wait_check("check under strobes");
        expect_reg(REG_CHECK_STATUS, check_word(1, shadow, 0, 0, 0), "CHECK_STATUS");
        expect_reg(REG_CHECK_CRC, nwl_model_crc(shadow), "CHECK_CRC");
        commit_shadow("commit after the check", pin);
      end

      // Strobe in the last cycle of a check, and in the first cycle in which
      // CHECK_STATUS.DONE is set, where COMMIT is judged on the new result
      for (int round = 0; round < 2; round++) begin
        longint access;
        wait_commit_done("before the check end race");
        read_epoch(epoch, active);
        shadow = 1 - active;
        start  = env.cycle + 2;
        access = start + 1;
        apb_at(apb_req(1, REG_CHECK_CTRL, CHECK_START), start, PIN_NONE);
        arm_action(CACT_COMMIT, nwl_model_crc(shadow));
        pin_at(access + CHECK_CYCLES - 1 + round);
        if (round == 0) begin
          expect_status(commit_word(0, CACT_COMMIT, REASON_ACCESS_BUSY),
                        "strobe in the last cycle of a check");
          expect_epoch(epoch, active, "strobe in the last cycle of a check");
        end else begin
          expect_status(commit_word(1, CACT_COMMIT, REASON_NONE),
                        "strobe in the first cycle of DONE");
          expect_epoch(epoch + 1, shadow, "strobe in the first cycle of DONE");
        end
      end
      seg.pending = 0;
      finish();
    endtask

    // =========================================================================
    // i_commit in the setup and the first access cycle of a check start
    // =========================================================================
    task automatic test_check_race();
      int                epoch;
      int                active;
      int                shadow;
      bit         [31:0] status_before;
      bit         [31:0] value;
      nwl_apb_req        req;
      two_banks_enabled();
      run_traffic(64, 128);
      for (int round = 0; round < 4; round++) begin
        env.wait_cycles(env.rng.range(50, 200));
        wait_commit_done("before the race");
        read_epoch(epoch, active);
        shadow = 1 - active;
        arm_action(CACT_COMMIT, nwl_model_crc(shadow));
        read_reg(REG_CHECK_STATUS, status_before);
        req = apb_req(1, REG_CHECK_CTRL, CHECK_START);

        if (round[0] == 0) begin
          // First access cycle: the check has started, so the strobe is refused
          apb_at(req, env.cycle + 2, PIN_ACCESS);
          if (req.slverr) nwl_log::error("check start refused with i_commit in its access cycle");
          expect_status(commit_word(0, CACT_COMMIT, REASON_ACCESS_BUSY),
                        "i_commit in the access cycle of a check start");
          expect_epoch(epoch, active, "i_commit in the access cycle of a check start");
          read_reg(REG_STATUS, value);
          if ((value & STATUS_CHECK_BUSY) == 0)
            nwl_log::error("no check running after a start raced by i_commit");
          wait_check("raced check");
          expect_reg(REG_CHECK_STATUS, check_word(1, shadow, 0, 0, 0),
                     "CHECK_STATUS of the raced check");
          expect_reg(REG_CHECK_CRC, nwl_model_crc(shadow), "CHECK_CRC of the raced check");
          commit_shadow("commit after the raced check", 1);
        end else begin
          // Setup cycle: the strobe goes first and the start is refused
          apb_at(req, env.cycle + 2, PIN_SETUP);
          if (!req.slverr) nwl_log::error("check start accepted after a commit in its setup cycle");
          expect_status(commit_word(1, CACT_COMMIT, REASON_NONE),
                        "i_commit in the setup cycle of a check start");
          expect_epoch(epoch + 1, shadow, "i_commit in the setup cycle of a check start");
          expect_reg(REG_CHECK_STATUS, status_before, "CHECK_STATUS after a refused start");
          read_reg(REG_IRQ_STATUS, value);
          if ((value & IRQ_TBL_ERR) == 0) nwl_log::error("refused check start left TBL_ERR clear");
        end
      end
      seg.pending = 0;
      finish();
    endtask

    // =========================================================================
    // i_commit in the setup and the first access cycle of a CMD write, to the
    // bank left active and to the shadow bank
    // =========================================================================
    task automatic cmd_race(int bank, bit [31:0] data, int pin, bit accept_expected, string what);
      nwl_apb_req req;
      longint     setup;
      write_reg(REG_DATA0, data);
      req   = apb_req(1, REG_CMD, port_cmd(bank, 1));
      setup = env.cycle + 2;
      apb_at(req, setup, pin);
      if (req.slverr == accept_expected)
        nwl_log::error($sformatf("%s: CMD write %0s", what, req.slverr ? "rejected" : "accepted"));
      if (trace_starts[int'((setup+(pin==PIN_ACCESS))%TRACE_CYCLES)] == 0)
        nwl_log::note($sformatf("%s: no start in the strobe beat", what));
    endtask

    task automatic test_cmd_race();
      bit [31:0] entry  [2];
      bit [31:0] value;
      int        epoch;
      int        active;
      two_banks_enabled();
      run_traffic(64, 64);
      env.wait_cycles(200);

      // Entries of both banks, each read while it is the shadow bank
      port_read(1, entry[1]);
      commit_shadow("bank 1 active", 1);
      wait_commit_done("bank 1 active");
      port_read(0, entry[0]);
      read_epoch(epoch, active);
      if (active != 1) nwl_log::error("bank 1 not active");

      // Setup cycle, write to the bank left active (1)
      arm_action(CACT_COMMIT, nwl_model_crc(0));
      cmd_race(1, ~entry[1], PIN_SETUP, 0, "i_commit in setup, old bank");
      expect_status(commit_word(1, CACT_COMMIT, REASON_NONE), "i_commit in setup, old bank");
      expect_epoch(epoch + 1, 0, "i_commit in setup, old bank");
      wait_commit_done("after setup, old bank");
      port_read(1, value);
      expect_equal("port entry of the old bank after a rejected write", value, entry[1]);

      // Setup cycle, write to the shadow bank (1), which the strobe makes active
      arm_action(CACT_COMMIT, nwl_model_crc(1));
      cmd_race(1, ~entry[1], PIN_SETUP, 0, "i_commit in setup, shadow bank");
      expect_status(commit_word(1, CACT_COMMIT, REASON_NONE), "i_commit in setup, shadow bank");
      expect_epoch(epoch + 2, 1, "i_commit in setup, shadow bank");
      wait_commit_done("after setup, shadow bank");
      arm_action(CACT_REVERT, 0);
      pin_at(env.cycle + 2);
      expect_status(commit_word(1, CACT_REVERT, REASON_NONE), "revert to read bank 1");
      wait_commit_done("after the revert");
      port_read(1, value);
      expect_equal("port entry of the shadow bank after a rejected write", value, entry[1]);

      // Access cycle, write to the active bank (0), rejected in its setup phase
      arm_action(CACT_COMMIT, nwl_model_crc(1));
      cmd_race(0, ~entry[0], PIN_ACCESS, 0, "i_commit in access, old bank");
      expect_status(commit_word(1, CACT_COMMIT, REASON_NONE), "i_commit in access, old bank");
      expect_epoch(epoch + 4, 1, "i_commit in access, old bank");
      wait_commit_done("after access, old bank");
      port_read(0, value);
      expect_equal("port entry of the old bank after a rejected write", value, entry[0]);

      // Access cycle, write of the same entry value to the shadow bank (0)
      arm_action(CACT_COMMIT, nwl_model_crc(0));
      cmd_race(0, entry[0], PIN_ACCESS, 1, "i_commit in access, shadow bank");
      expect_status(commit_word(0, CACT_COMMIT, REASON_ACCESS_BUSY),
                    "i_commit in access, shadow bank");
      expect_epoch(epoch + 4, 1, "i_commit in access, shadow bank");
      expect_reg(REG_BANK_STATUS, 32'h0000_0055, "BANK_STATUS after the shadow bank was written");

      // Written after its check and its commit
      arm_action(CACT_COMMIT, nwl_model_crc(0));
      pin_at(env.cycle + 2);
      expect_status(commit_word(0, CACT_COMMIT, REASON_NOT_CHECKED), "COMMIT after a write");
      arm_action(CACT_REVERT, 0);
      pin_at(env.cycle + 2);
      expect_status(commit_word(0, CACT_REVERT, REASON_NO_REVERT), "REVERT after a write");
      check_shadow("check after the write", 1);
      commit_shadow("commit after the write", 0);
      seg.pending = 0;
      finish();
    endtask

    // =========================================================================
    // i_commit and the local strobe in one cycle
    // =========================================================================
    task automatic test_pin_local();
      int         epoch;
      int         active;
      nwl_apb_req req;
      two_banks_enabled();
      run_traffic(64, 128);
      for (int round = 0; round < 3; round++) begin
        env.wait_cycles(env.rng.range(100, 200));
        wait_commit_done("before the double strobe");
        read_epoch(epoch, active);
        case (round)
          0: arm_action(CACT_COMMIT, nwl_model_crc(1 - active));
          1: arm_action(CACT_REVERT, 0);
          default: ;
        endcase
        req = apb_req(1, REG_COMMIT_CTRL, COMMIT_STROBE);
        apb_at(req, env.cycle + 2, PIN_ACCESS);
        env.wait_cycles(2);
        if (round < 2) begin
          expect_status(commit_word(1, (round == 0) ? CACT_COMMIT : CACT_REVERT, REASON_NONE),
                        "i_commit with the local strobe");
          expect_epoch(epoch + 1, 1 - active, "i_commit with the local strobe");
        end else begin
          expect_status(commit_word(0, CACT_NONE, REASON_NOT_ARMED),
                        "i_commit with the local strobe, nothing armed");
          expect_epoch(epoch, active, "i_commit with the local strobe, nothing armed");
        end
      end

      // Strobe in the access cycle of the write that arms COMMIT: judged with
      // nothing armed, and the action stays armed
      wait_commit_done("before the arming race");
      read_epoch(epoch, active);
      write_reg(REG_COMMIT_CRC, nwl_model_crc(1 - active));
      req = apb_req(1, REG_COMMIT_CTRL, CACT_COMMIT);
      apb_at(req, env.cycle + 2, PIN_ACCESS);
      expect_reg(REG_COMMIT_STATUS, commit_word(0, CACT_NONE, REASON_NOT_ARMED),
                 "strobe with the arming write: COMMIT_STATUS");
      expect_reg(REG_COMMIT_CTRL, CACT_COMMIT,
                 "COMMIT_CTRL armed by the write of the strobe cycle");
      pin_at(env.cycle + 2);
      expect_status(commit_word(1, CACT_COMMIT, REASON_NONE), "strobe after the arming race");
      expect_epoch(epoch + 1, 1 - active, "strobe after the arming race");

      // Strobe in the access cycle of a COMMIT_CRC write compares the old value
      wait_commit_done("before the CRC race");
      read_epoch(epoch, active);
      arm_action(CACT_COMMIT, ~nwl_model_crc(1 - active));
      req = apb_req(1, REG_COMMIT_CRC, nwl_model_crc(1 - active));
      apb_at(req, env.cycle + 2, PIN_ACCESS);
      expect_status(commit_word(0, CACT_COMMIT, REASON_CRC_MISMATCH), "strobe with the CRC write");
      expect_reg(REG_COMMIT_CRC, nwl_model_crc(1 - active), "COMMIT_CRC after the CRC race");
      write_reg(REG_COMMIT_CTRL, CACT_COMMIT);
      pin_at(env.cycle + 2);
      expect_status(commit_word(1, CACT_COMMIT, REASON_NONE), "strobe after the CRC race");
      expect_epoch(epoch + 1, 1 - active, "strobe after the CRC race");
      seg.pending = 0;
      finish();
    endtask

    // =========================================================================
    // Refusals that change nothing
    // =========================================================================
    // COMMIT_STATUS.ACTION records 0 for nothing armed and for ACTION 3
    task automatic refused(int action, bit [31:0] crc, int reason, bit pin, string what);
      bit [31:0] bank_status;
      bit [31:0] value;
      int        epoch;
      int        active;
      int        recorded;
      bit [31:0] expected_ctrl;
      read_reg(REG_BANK_STATUS, bank_status);
      read_epoch(epoch, active);
      write_reg(REG_IRQ_STATUS, IRQ_COMMIT_REFUSED);
      if (action >= 0) arm_action(action, crc);
      expected_ctrl = (action >= 0) ? 32'(action) : 0;
      expect_reg(REG_COMMIT_CTRL, expected_ctrl, {what, ": COMMIT_CTRL before the strobe"});
      if (pin) pin_at(env.cycle + 2);
      else local_strobe_at(env.cycle + 1);
      recorded = (action == CACT_COMMIT || action == CACT_REVERT) ? action : CACT_NONE;
      expect_reg(REG_COMMIT_STATUS, commit_word(0, recorded, reason), {what, ": COMMIT_STATUS"});
      expect_reg(REG_COMMIT_CTRL, 0, {what, ": COMMIT_CTRL"});
      expect_epoch(epoch, active, what);
      expect_reg(REG_BANK_STATUS, bank_status, {what, ": BANK_STATUS"});
      read_reg(REG_IRQ_STATUS, value);
      if ((value & IRQ_COMMIT_REFUSED) == 0) nwl_log::error({what, ": COMMIT_REFUSED clear"});
    endtask

    task automatic test_refusals();
      bit [31:0] entry;
      env.cycle_limit = 200_000;
      expect_reg(REG_BANK_STATUS, 32'h0000_0002, "BANK_STATUS after reset");
      refused(-1, 0, REASON_NOT_ARMED, 1, "nothing armed");
      refused(CACT_REVERT, 0, REASON_NO_REVERT, 0, "REVERT after reset");
      refused(3, 0, REASON_NOT_ARMED, 1, "ACTION 3");

      // Written, not checked
      load_bank(program_path, 1);
      refused(CACT_COMMIT, nwl_model_crc(1), REASON_NOT_CHECKED, 0, "COMMIT before a check");
      check_shadow("first check", 1);
      refused(CACT_COMMIT, nwl_model_crc(1) ^ 32'h0000_0100, REASON_CRC_MISMATCH, 1,
              "COMMIT with a wrong CRC");

      // A write after the check, of the value already held
      port_read(1, entry);
      write_reg(REG_DATA0, entry);
      write_reg(REG_CMD, port_cmd(1, 1));
      refused(CACT_COMMIT, nwl_model_crc(1), REASON_NOT_CHECKED, 0, "COMMIT after a write");
      expect_reg(REG_CHECK_STATUS, check_word(1, 1, 0, 0, 0), "CHECK_STATUS kept after a write");

      check_shadow("second check", 1);
      commit_shadow("commit after the refusals", 1);
      wait_commit_done("after the commit");

      // Bank 0 was never committed
      refused(CACT_REVERT, 0, REASON_NO_REVERT, 1, "REVERT to a bank never committed");
      enable();
      run_traffic(64, 256);
      env.wait_cycles(500);
      seg.pending = 0;
      finish();
    endtask

    // =========================================================================
    // Consistency rules: the first failure named, COMMIT refused
    // =========================================================================
    task automatic test_rule();
      bit [31:0] status;
      bit [31:0] crc;
      int        rule;
      int        step;
      int        index;
      int        pass;
      env.cycle_limit = 100_000;
      if (rule_expected < 0) nwl_log::error("no expected rule given (+RULE)");
      load_bank(program_path, 1);
      run_check(status, crc);
      pass = nwl_model_check(1, rule, step, index);
      if (rule_expected == 0) begin
        expect_equal("model check of the passing image", pass, 1);
        expect_equal("CHECK_STATUS", status, check_word(1, 1, 0, 0, 0));
      end else begin
        expect_equal("model check of the failing image", pass, 0);
        expect_equal("model rule", rule, rule_expected);
        expect_equal("model step", step, step_expected);
        expect_equal("model index", index, index_expected);
        expect_equal("CHECK_STATUS", status, check_word(
                     0, 1, rule_expected, step_expected, index_expected));
      end
      expect_equal("CHECK_CRC", crc, nwl_model_crc(1));
      expect_reg(REG_CHECK_CRC, nwl_model_crc(1), "CHECK_CRC read again");

      arm_action(CACT_COMMIT, nwl_model_crc(1));
      pin_at(env.cycle + 2);
      if (rule_expected == 0) begin
        expect_status(commit_word(1, CACT_COMMIT, REASON_NONE), "COMMIT of the passing image");
        wait_commit_done("after the commit");
        expect_reg(REG_BANK_STATUS, 32'h0000_0055, "BANK_STATUS after the commit");
        enable();
        run_traffic(64, 256);
        env.wait_cycles(1000);
        seg.pending = 0;
      end else begin
        expect_status(commit_word(0, CACT_COMMIT, REASON_CHECK_FAILED),
                      "COMMIT of the failing image");
        expect_reg(REG_BANK_STATUS, 32'h0000_0002, "BANK_STATUS after the failed check");
      end
      finish();
    endtask

    // =========================================================================
    // Access to the active and to the draining bank, and the first cycle in
    // which the drain has ended
    // =========================================================================
    task automatic test_access_bank();
      bit         [31:0] entry;
      bit         [31:0] value;
      bit         [31:0] cmd_before;
      bit                slverr;
      int                epoch;
      int                active;
      longint            strobe;
      longint            rise;
      int                drain_cycles;
      nwl_apb_req        req;
      env.cycle_limit = 200_000;

      // Bank 1 active: its entry is read first, while it is still the shadow
      load_bank(program_path, 1);
      port_read(1, entry);
      check_shadow("bank 1", 1);
      commit_shadow("bank 1", 1);
      wait_commit_done("bank 1 committed");
      read_reg(REG_CMD, cmd_before);
      write_reg(REG_DATA0, ~entry);
      apb.write(REG_CMD, port_cmd(1, 1), slverr);
      if (!slverr) nwl_log::error("CMD write to the active bank accepted");
      apb.write(REG_CMD, port_cmd(1, 0), slverr);
      if (!slverr) nwl_log::error("CMD read of the active bank accepted");
      expect_reg(REG_CMD, cmd_before, "CMD after rejected commands");
      read_reg(REG_IRQ_STATUS, value);
      if ((value & IRQ_TBL_ERR) == 0) nwl_log::error("TBL_ERR clear after a rejected CMD");

      // Bank 0 committed under traffic, bank 1 drains
      load_bank(second_path, 0);
      check_shadow("bank 0", 1);
      enable();
      sb.latency_check = 1;
      run_traffic(64, 256);
      env.wait_cycles(300);
      commit_shadow("bank 0", 0);
      write_reg(REG_DATA0, ~entry);
      strobe = env.cycle;
      apb.write(REG_CMD, port_cmd(1, 1), slverr);
      if (!slverr) nwl_log::error("CMD write to the draining bank accepted");
      if (done_at(strobe + 1))
        nwl_log::error("o_commit_done high at the write to the draining bank");
      apb.write(REG_CMD, port_cmd(0, 1), slverr);
      if (!slverr) nwl_log::error("CMD write to the newly active bank accepted");
      wait_commit_done("bank 1 drained");
      port_read(1, value);
      expect_equal("port entry of bank 1 after rejected writes", value, entry);
      stop_traffic();
      env.wait_cycles(20);

      // Without traffic the drain takes the same time every time: measured
      // once, then probed one cycle before its end and in its first cycle
      for (int round = 0; round < 3; round++) begin
        read_epoch(epoch, active);
        arm_action(CACT_COMMIT, nwl_model_crc(1 - active));
        strobe = env.cycle + 2;
        pin_at(strobe);
        if (round == 0) begin
          wait_drain(strobe, "drain without traffic");
          env.wait_cycles(1);
          rise = strobe + 1;
          while (rise < env.cycle && !done_at(rise)) rise++;
          drain_cycles = int'(rise - strobe);
          $display("METRIC test=%s drain_cycles=%0d", name, drain_cycles);
          if (drain_cycles < STAMP_LAG || drain_cycles > DRAIN_LIMIT)
            nwl_log::error($sformatf("drain without traffic took %0d cycles", drain_cycles));
        end else begin
          req = apb_req(1, REG_CMD, port_cmd(active, 0));
          apb_at(req, strobe + drain_cycles - 2 + round, PIN_NONE);
          if (round == 1) begin
            if (done_at(strobe + drain_cycles - 1)) nwl_log::error("drain ended a cycle early");
            if (!req.slverr) nwl_log::error("CMD read accepted in the last cycle of the drain");
          end else begin
            if (!done_at(strobe + drain_cycles) || done_at(strobe + drain_cycles - 1))
              nwl_log::error("drain end moved between rounds");
            if (req.slverr)
              nwl_log::error("CMD read rejected in the first cycle of a high o_commit_done");
          end
        end
        wait_commit_done("after the probe");
      end
      finish();
    endtask

    // =========================================================================
    // Commit with ready low: results keep their epochs, the drain still ends
    // =========================================================================
    task automatic test_ready_low();
      int     epoch;
      int     active;
      longint strobe;
      longint rise;
      env.cycle_limit = 200_000;
      two_banks();
      enable();
      for (int round = 0; round < 3; round++) begin
        wait_commit_done("before the stall");
        read_epoch(epoch, active);
        arm_action(CACT_COMMIT, nwl_model_crc(1 - active));
        env.mon.mode = READY_RANDOM;
        env.mon.ready_pct = 0;
        profile(64, 128);
        seg.pending += 20;
        env.wait_cycles(30);
        strobe = env.cycle + 2;
        pin_at(strobe);
        seg.pending += 20;
        wait_drain(strobe, "drain with ready low");
        env.wait_cycles(1);
        rise = strobe + 1;
        while (rise < env.cycle && !done_at(rise)) rise++;
        $display("METRIC test=%s round=%0d drain_cycles=%0d", name, round, rise - strobe);
        if (rise - strobe > DRAIN_LIMIT)
          nwl_log::error($sformatf("drain took %0d cycles with ready low", rise - strobe));
        if (!trace_valid[int'(rise%TRACE_CYCLES)] || trace_ready[int'(rise%TRACE_CYCLES)])
          nwl_log::error("no result waiting with ready low when the drain ended");
        expect_status(commit_word(1, CACT_COMMIT, REASON_NONE), "commit with ready low");
        expect_epoch(epoch + 1, 1 - active, "commit with ready low");
        wait_sent();
        env.wait_cycles(LATENCY_LIMIT);
        expect_reg(REG_INFLIGHT, 0, "INFLIGHT while the results wait");
        env.mon.mode = READY_HIGH;
        wait_results();
      end
      finish();
    endtask

    // =========================================================================
    // Reset in mid-drain and in mid-check
    // =========================================================================
    task automatic test_reset_mid(bit in_check);
      int                epoch;
      int                active;
      longint            strobe;
      longint            first_high;
      bit         [31:0] value;
      nwl_apb_req        req;
      env.cycle_limit = 200_000;
      two_banks();
      enable();
      run_traffic(64, 256);
      for (int round = 0; round < 2; round++) begin
        env.wait_cycles(300);
        read_epoch(epoch, active);
        if (in_check) begin
          write_reg(REG_CHECK_CTRL, CHECK_START);
          env.wait_cycles(env.rng.range(50, 400));
          read_reg(REG_STATUS, value);
          if ((value & STATUS_CHECK_BUSY) == 0) nwl_log::error("no check running before the reset");
        end else begin
          arm_action(CACT_COMMIT, nwl_model_crc(1 - active));
          strobe = env.cycle + 2;
          pin_at(strobe);
          env.wait_cycles(env.rng.range(10, 40));
          if (env.vif.commit_done) nwl_log::error("drain over before the reset");
        end

        // Strobe and APB access in the first cycle after reset
        first_high = env.cycle + 2 + 4;
        env.reset_window(env.cycle + 2, 4);
        before_cycle(first_high, "first cycle after reset");
        apb.commit_pulse = 1;
        req = apb_req(1, REG_COMMIT_CRC, 32'h5A5A_1234);
        apb.access(req);
        if (req.slverr || req.in_reset || req.aborted)
          nwl_log::error("APB write in the first cycle after reset did not complete normally");
        expect_reg(REG_COMMIT_CRC, 32'h5A5A_1234, "COMMIT_CRC written in the first cycle");
        expect_status(commit_word(0, CACT_NONE, REASON_NOT_ARMED), "strobe after reset");
        expect_reg(REG_EPOCH, 0, "EPOCH after reset");
        expect_reg(REG_BANK_STATUS, 32'h0000_0002, "BANK_STATUS after reset");
        expect_reg(REG_CHECK_STATUS, 0, "CHECK_STATUS after reset");
        read_reg(REG_IRQ_STATUS, value);
        if ((value & IRQ_COMMIT_BITS) != IRQ_COMMIT_REFUSED)
          nwl_log::error($sformatf("IRQ_STATUS %08h after the strobe after reset", value));

        // A packet cut by the reset leaves orphan segments in the first beats
        // after it. ORPHAN is kept by the clear, because the closing checks
        // expect it from the orphan count since reset.
        if (((value & IRQ_ORPHAN) != 0) != (rx.orphans != 0))
          nwl_log::error($sformatf(
                         "IRQ_STATUS %08h after %0d orphan segments since reset", value, rx.orphans));
        write_reg(REG_IRQ_STATUS, IRQ_ALL & ~IRQ_ORPHAN);

        // Everything reloaded
        seg.pending = 0;
        wait_sent();
        wait_results();
        two_banks();
        enable();
        run_traffic(64, 256);
      end
      seg.pending = 0;
      if (!in_check) begin
        wait_sent();
        wait_results();
        for (int distance = 1; distance <= 2; distance++) begin
          for (int table_id = CMD_TABLE_UCODE; table_id <= CMD_TABLE_PORT; table_id++) begin
            late_write_reset(table_id, distance);
          end
        end
      end
      finish();
    endtask

    // =========================================================================
    // CMD write completing one or two cycles before reset
    // =========================================================================
    function bit [TBL_DATA_BITS-1:0] random_entry(bit [31:0] command);
      bit [TBL_DATA_BITS-1:0] words = {env.rng.wide(), env.rng.wide()};
      words &= entry_mask(command);
      if (int'(command[1:0]) == CMD_TABLE_TRAN) words[0] = 1'b1;
      return words;
    endfunction

    function string table_name(int table_id);
      case (table_id)
        CMD_TABLE_UCODE: return "microcode";
        CMD_TABLE_TRAN: return "transition";
        default: return "port";
      endcase
    endfunction

    // A transition entry is written one edge after the write completes, so
    // a write completing just before reset keeps the entry's old contents.
    // Reset clears the valid bit of every transition entry.
    task automatic late_write_reset(int table_id, int distance);
      bit         [             31:0] command      [3];
      bit         [TBL_DATA_BITS-1:0] old_words    [3];
      bit         [TBL_DATA_BITS-1:0] new_words;
      bit         [TBL_DATA_BITS-1:0] expected;
      longint                         finish_cycle;
      longint                         first_low;
      int                             shadow;
      nwl_apb_req                     req;
      string                          what;
      what = $sformatf("%0s write completing at reset - %0d", table_name(table_id), distance);
      wait_commit_done(what);
      shadow_bank(shadow);
      if (shadow != 1) begin
        nwl_log::error($sformatf("%s: shadow bank %0d, bank 1 expected", what, shadow));
        return;
      end

      // Old values
      for (int t = CMD_TABLE_UCODE; t <= CMD_TABLE_PORT; t++) begin
        command[t]   = random_cmd(t, 1, 1);
        old_words[t] = random_entry(command[t]);
        write_entry(1, command[t] & CMD_KEY_MASK, old_words[t]);
      end
      new_words = random_entry(command[table_id]);
      if (((new_words ^ old_words[table_id]) >> 1) == 0) new_words[1] = !new_words[1];
      stage_entry(command[table_id], new_words);

      // New value, reset placed after the cycle in which the write completes
      req = apb_req(1, REG_CMD, command[table_id]);
      apb_at(req, env.cycle + 2, PIN_NONE);
      finish_cycle = req.setup_cycle + 1 + req.waits;
      first_low = finish_cycle + distance;
      env.reset_window(first_low, LATE_RESET_CYCLES);
      if (req.slverr || req.in_reset || req.aborted)
        nwl_log::error($sformatf("%s: CMD write %08h not accepted", what, command[table_id]));
      if (env.cycle != finish_cycle)
        nwl_log::error(
            $sformatf(
            "%s: write completed in cycle %0d, seen in cycle %0d", what, finish_cycle, env.cycle));
      before_cycle(first_low + LATE_RESET_CYCLES + 3, "read back after reset");

      // Read back from the shadow bank after reset
      for (int t = CMD_TABLE_UCODE; t <= CMD_TABLE_PORT; t++) begin
        expected = old_words[t];
        if (t == table_id && !(t == CMD_TABLE_TRAN && distance == 1)) expected = new_words;
        if (t == CMD_TABLE_TRAN) expected[0] = 1'b0;
        bank_image[1][command[t]&CMD_KEY_MASK] = expected;
        write_reg(REG_CMD, command[t] & ~CMD_WRITE);
        expect_entry(command[t], expected, $sformatf("%s, %0s entry", what, table_name(t)));
      end
    endtask

    // =========================================================================
    // Interrupt bits of table replacement, and the check time
    // =========================================================================
    // An event of cycle E is seen from cycle E + 1, in IRQ_STATUS and on
    // o_irq alike, so o_irq must rise in exactly the given cycle
    task automatic irq_event(bit [31:0] bit_mask, longint expected, string what);
      longint rise = -1;
      for (longint c = expected - 4; c <= env.cycle; c++) begin
        if (irq_at(c) && rise < 0) rise = c;
      end
      if (rise < 0) nwl_log::error({what, ": o_irq not raised"});
      else if (rise != expected)
        nwl_log::error($sformatf("%s: o_irq rose in cycle %0d, expected %0d", what, rise, expected
                       ));
      expect_reg(REG_IRQ_STATUS, bit_mask, {what, ": IRQ_STATUS"});
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      env.wait_cycles(2);
      if (env.vif.irq) nwl_log::error({what, ": o_irq high after the clear"});
    endtask

    // TBL_ERR is set at the end of the first access cycle of the refused
    // transfer, so a read set up in the cycle after it already sees the bit
    task automatic tbl_err_seen(longint setup, string what);
      nwl_apb_req req = apb_req(0, REG_IRQ_STATUS, 0);
      apb_at(req, setup, PIN_NONE);
      if ((req.rdata & IRQ_TBL_ERR) == 0)
        nwl_log::error($sformatf(
                       "%s: IRQ_STATUS %08h in the cycle after its access cycle", what, req.rdata));
    endtask

    task automatic test_irq();
      bit         [31:0] value;
      longint            setup;
      longint            access;
      longint            strobe;
      longint            rise;
      int                shadow;
      int                epoch;
      int                active;
      int                drain_cycles;
      nwl_apb_req        req;
      env.cycle_limit = 100_000;
      write_reg(REG_IRQ_STATUS, IRQ_ALL);

      // TBL_ERR: CMD read of the active bank
      write_reg(REG_IRQ_ENABLE, IRQ_TBL_ERR);
      req   = apb_req(1, REG_CMD, port_cmd(0, 0));
      setup = env.cycle + 2;
      apb_at(req, setup, PIN_NONE);
      if (!req.slverr) nwl_log::error("CMD read of the active bank accepted");
      tbl_err_seen(setup + 2, "rejected CMD write");
      env.wait_cycles(3);
      irq_event(IRQ_TBL_ERR, setup + 2, "TBL_ERR of a rejected CMD write");

      // COMMIT_REFUSED: a strobe with nothing armed
      write_reg(REG_IRQ_ENABLE, IRQ_COMMIT_REFUSED);
      strobe = env.cycle + 2;
      pin_at(strobe);
      env.wait_cycles(3);
      irq_event(IRQ_COMMIT_REFUSED, strobe + 1, "COMMIT_REFUSED");

      // CHECK_DONE: BUSY from the cycle after the access cycle, DONE exactly
      // CHECK_CYCLES after it, seen by reads set up one cycle either side
      load_bank(program_path, 1);
      write_reg(REG_IRQ_ENABLE, IRQ_CHECK_DONE);
      for (int round = 0; round < 2; round++) begin
        setup  = env.cycle + 2;
        access = setup + 1;
        apb_at(apb_req(1, REG_CHECK_CTRL, CHECK_START), setup, PIN_NONE);
        req = apb_req(0, REG_STATUS, 0);
        apb_at(req, access + 1, PIN_NONE);
        if ((req.rdata & STATUS_CHECK_BUSY) == 0)
          nwl_log::error("STATUS.CHECK_BUSY clear in the cycle after the start's access cycle");
        req = apb_req(0, REG_CHECK_STATUS, 0);
        apb_at(req, access + CHECK_CYCLES - 1 + round, PIN_NONE);
        if (round == 0 && req.rdata != CHECK_BIT_BUSY)
          nwl_log::error($sformatf("CHECK_STATUS %08h one cycle before the check's end", req.rdata
                         ));
        if (round == 1 && req.rdata != check_word(1, 1, 0, 0, 0))
          nwl_log::error($sformatf(
                         "CHECK_STATUS %08h at CHECK_CYCLES after the access cycle", req.rdata));
        if (irq_at(access + CHECK_CYCLES - 1)) nwl_log::error("o_irq high before the check ended");
        env.wait_cycles(3);
        irq_event(IRQ_CHECK_DONE, access + CHECK_CYCLES, "CHECK_DONE");
      end
      expect_reg(REG_CHECK_CRC, nwl_model_crc(1), "CHECK_CRC");

      // TBL_ERR: second start while a check runs. The refused start leaves
      // the running check and the result of the last one as they were.
      write_reg(REG_IRQ_ENABLE, IRQ_TBL_ERR);
      setup  = env.cycle + 2;
      access = setup + 1;
      apb_at(apb_req(1, REG_CHECK_CTRL, CHECK_START), setup, PIN_NONE);
      req   = apb_req(1, REG_CHECK_CTRL, CHECK_START);
      setup = access + 4;
      apb_at(req, setup, PIN_NONE);
      if (!req.slverr) nwl_log::error("check start accepted while a check runs");
      tbl_err_seen(setup + 2, "refused check start");
      env.wait_cycles(3);
      irq_event(IRQ_TBL_ERR, setup + 2, "TBL_ERR of a refused check start");
      expect_reg(REG_CHECK_STATUS, (check_word(1, 1, 0, 0, 0) & ~CHECK_BIT_DONE) | CHECK_BIT_BUSY,
                 "CHECK_STATUS after a refused start");
      if (env.cycle >= access + CHECK_CYCLES)
        nwl_log::error("refused start and its reads fell outside the check");
      wait_check("check after a refused start");
      expect_reg(REG_CHECK_STATUS, check_word(1, 1, 0, 0, 0),
                 "CHECK_STATUS of the check after a refused start");
      write_reg(REG_IRQ_STATUS, IRQ_ALL);

      // DRAIN_DONE: the drain ends in the cycle before o_commit_done rises,
      // so the bit is seen from the cycle in which it rises. Without traffic
      // every drain takes as long as the first, so later reads are set up
      // one cycle before and in the cycle of the rise.
      write_reg(REG_IRQ_ENABLE, IRQ_DRAIN_DONE);
      for (int round = 0; round < 3; round++) begin
        read_epoch(epoch, active);
        shadow = 1 - active;
        if (round == 0) begin
          arm_action(CACT_COMMIT, nwl_model_crc(shadow));
          strobe = env.cycle + 2;
          pin_at(strobe);
          wait_drain(strobe, "drain");
          env.wait_cycles(2);
          rise = strobe + 1;
          while (rise < env.cycle && !done_at(rise)) rise++;
          drain_cycles = int'(rise - strobe);
          if (irq_at(rise - 1)) nwl_log::error("o_irq high before the drain ended");
          irq_event(IRQ_DRAIN_DONE, rise, "DRAIN_DONE");
          load_bank(program_path, 0);
          check_shadow("bank 0", 1);
        end else begin
          arm_action(CACT_COMMIT, nwl_model_crc(shadow));
          strobe = env.cycle + 2;
          pin_at(strobe);
          req = apb_req(0, REG_IRQ_STATUS, 0);
          apb_at(req, strobe + drain_cycles - 2 + round, PIN_NONE);
          if (round == 1 && (req.rdata & IRQ_DRAIN_DONE) != 0)
            nwl_log::error("DRAIN_DONE read set one cycle before o_commit_done rose");
          if (round == 2 && (req.rdata & IRQ_DRAIN_DONE) == 0)
            nwl_log::error("DRAIN_DONE read clear in the cycle in which o_commit_done rose");
          if (done_at(strobe + drain_cycles - 1) || !done_at(strobe + drain_cycles))
            nwl_log::error("drain end moved between rounds");
          wait_commit_done("after the DRAIN_DONE read");
          write_reg(REG_IRQ_STATUS, IRQ_ALL);
        end
      end

      // Events with the enables clear leave o_irq low
      write_reg(REG_IRQ_ENABLE, 0);
      pin_at(env.cycle + 2);
      env.wait_cycles(3);
      if (env.vif.irq) nwl_log::error("o_irq high with IRQ_ENABLE clear");
      expect_reg(REG_IRQ_STATUS, IRQ_COMMIT_REFUSED, "IRQ_STATUS with enables clear");
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      enable();
      run_traffic(64, 256);
      env.wait_cycles(500);
      seg.pending = 0;
      finish();
    endtask

    // =========================================================================
    // Strobes in every access and wait cycle of accepted CMD writes and reads
    // of the shadow bank
    // =========================================================================
    function bit [31:0] table_cmd(int table_id, int bank, bit write, int step, int index);
      return 32'(table_id) | (32'(bank) << 2) | (32'(write) << 3) | (32'(step) << 4) |
          (32'(index) << 8);
    endfunction

    // Entry at a random step and index of the table
    function bit [31:0] random_cmd(int table_id, int bank, bit write);
      int step = int'(env.rng.below(STEP_COUNT));
      case (table_id)
        CMD_TABLE_UCODE:
        return table_cmd(table_id, bank, write, step, int'(env.rng.below(UC_DEPTH)));
        CMD_TABLE_TRAN:
        return table_cmd(table_id, bank, write, step, int'(env.rng.below(TC_ENTRIES)));
        default: return table_cmd(table_id, bank, write, 0, int'(env.rng.below(PORT_COUNT)));
      endcase
    endfunction

    function int cmd_waits(bit [31:0] command);
      if (!command[3] && command[1:0] != 2'(CMD_TABLE_PORT)) return CMD_WAITS_STEP_READ;
      return CMD_WAITS_SHORT;
    endfunction

    function bit [TBL_DATA_BITS-1:0] entry_mask(bit [31:0] command);
      bit [TBL_DATA_BITS-1:0] mask = '0;
      int bits;
      case (int'(command[1:0]))
        CMD_TABLE_UCODE: bits = UCODE_ENTRY_BITS;
        CMD_TABLE_TRAN: bits = TRAN_ENTRY_BITS;
        default: bits = PORT_ENTRY_BITS;
      endcase
      for (int b = 0; b < bits; b++) mask[b] = 1'b1;
      return mask;
    endfunction

    task automatic stage_entry(bit [31:0] command, bit [TBL_DATA_BITS-1:0] words);
      for (int w = 0; w < entry_words(command); w++)
        write_reg(REG_DATA0 + 12'(4 * w), words[w*32+:32]);
    endtask

    // Entry as DATA holds it after a CMD read
    task automatic read_entry(bit [31:0] command, output bit [TBL_DATA_BITS-1:0] words);
      bit [31:0] value;
      words = '0;
      for (int w = 0; w < entry_words(command); w++) begin
        read_reg(REG_DATA0 + 12'(4 * w), value);
        words[w*32+:32] = value;
      end
    endtask

    task automatic expect_entry(bit [31:0] command, bit [TBL_DATA_BITS-1:0] expected, string what);
      bit [TBL_DATA_BITS-1:0] seen;
      read_entry(command, seen);
      if (seen != expected)
        nwl_log::error(
            $sformatf(
            "%s: entry %04h reads %h, expected %h", what, command & CMD_KEY_MASK, seen, expected));
    endtask

    // Accepted CMD write with i_commit in the given cycle of its access
    // phase, counted from 1 for the first access cycle
    task automatic busy_strobe(bit [31:0] command, int action, int offset, bit busy_expected,
                               int reason_expected, string what);
      nwl_apb_req req;
      longint     setup;
      int         epoch;
      int         active;
      read_epoch(epoch, active);
      arm_action(action, (action == CACT_COMMIT) ? nwl_model_crc(1 - active) : 0);
      req = apb_req(1, REG_CMD, command);
      setup = env.cycle + 2;
      apb.commit_at = setup + offset;
      apb_at(req, setup, PIN_NONE);
      while (env.cycle < setup + offset) env.wait_cycles(1);
      if (req.slverr) nwl_log::error($sformatf("%s: CMD write %08h rejected", what, command));
      expect_equal({what, ": wait states"}, req.waits, cmd_waits(command));
      if (apb.pin_cycle != setup + offset)
        nwl_log::error($sformatf(
                       "%s: i_commit in cycle %0d, planned %0d", what, apb.pin_cycle, setup + offset
                       ));
      if (busy_expected != (offset <= req.waits + 1))
        nwl_log::error(
            $sformatf(
            "%s: strobe %0d cycles after the setup of a %0d-wait transfer", what, offset, req.waits
            ));
      if (reason_expected == REASON_NONE) begin
        expect_status(commit_word(1, action, REASON_NONE), what);
        expect_epoch(epoch + 1, 1 - active, what);
      end else begin
        expect_status(commit_word(0, action, reason_expected), what);
        expect_epoch(epoch, active, what);
      end
    endtask

    task automatic test_cmd_busy();
      int                        epoch;
      int                        active;
      int                        shadow;
      int                        action;
      int                        strobes;
      bit    [             31:0] command;
      bit    [TBL_DATA_BITS-1:0] words;
      bit                        written [int unsigned];
      string                     what;
      two_banks_enabled();
      run_traffic(64, 128);
      env.wait_cycles(200);

      // Reads, where COMMIT and REVERT would be accepted but for the access
      read_epoch(epoch, active);
      shadow = 1 - active;
      for (int table_id = CMD_TABLE_UCODE; table_id <= CMD_TABLE_PORT; table_id++) begin
        for (
            int offset = 1; offset <= cmd_waits(table_cmd(table_id, 0, 0, 0, 0)) + 1; offset++
        ) begin
          for (int turn = 0; turn < 2; turn++) begin
            action = turn ? CACT_REVERT : CACT_COMMIT;
            command = random_cmd(table_id, shadow, 0);
            what = $sformatf(
                "%0s in access cycle %0d of a read of %04h",
                turn ? "REVERT" : "COMMIT",
                offset,
                command & CMD_KEY_MASK
            );
            busy_strobe(command, action, offset, 1, REASON_ACCESS_BUSY, what);
            expect_entry(command, bank_image[shadow][command&CMD_KEY_MASK], what);
            strobes++;
          end
        end
      end

      // The cycle after a read is no longer busy, so COMMIT is accepted
      command = random_cmd(CMD_TABLE_UCODE, shadow, 0);
      busy_strobe(command, CACT_COMMIT, CMD_WAITS_STEP_READ + 2, 0, REASON_NONE,
                  "COMMIT in the cycle after a read");
      expect_entry(command, bank_image[shadow][command&CMD_KEY_MASK],
                   "COMMIT in the cycle after a read");
      wait_commit_done("after the commit");

      // Writes of a changed entry, which land while the strobe is refused
      read_epoch(epoch, active);
      shadow = 1 - active;
      for (int table_id = CMD_TABLE_UCODE; table_id <= CMD_TABLE_PORT; table_id++) begin
        for (int offset = 1; offset <= CMD_WAITS_SHORT + 1; offset++) begin
          for (int turn = 0; turn < 2; turn++) begin
            action = turn ? CACT_REVERT : CACT_COMMIT;
            command = random_cmd(table_id, shadow, 1);
            words   = (bank_image[shadow][command&CMD_KEY_MASK] ^ {env.rng.wide(), env.rng.wide()})
                & entry_mask(command);
            if (words == bank_image[shadow][command&CMD_KEY_MASK]) words[1] = !words[1];
            what = $sformatf(
                "%0s in access cycle %0d of a write of %04h",
                turn ? "REVERT" : "COMMIT",
                offset,
                command & CMD_KEY_MASK
            );
            stage_entry(command, words);
            busy_strobe(command, action, offset, 1, REASON_ACCESS_BUSY, what);
            written[command&CMD_KEY_MASK] = 1;
            write_reg(REG_CMD, command & ~CMD_WRITE);
            expect_entry(command, words, what);
            strobes++;
          end
        end
      end

      // In the cycle after a write the bank's own state decides, and a
      // written bank is neither committed nor checked
      for (int turn = 0; turn < 2; turn++) begin
        action  = turn ? CACT_REVERT : CACT_COMMIT;
        command = random_cmd(CMD_TABLE_PORT, shadow, 1);
        words   = bank_image[shadow][command&CMD_KEY_MASK];
        stage_entry(command, words);
        busy_strobe(command, action, CMD_WAITS_SHORT + 2, 0,
                    turn ? REASON_NO_REVERT : REASON_NOT_CHECKED, $sformatf(
                    "%0s in the cycle after a write", turn ? "REVERT" : "COMMIT"));
      end
      $display("METRIC test=%s busy_strobes=%0d", name, strobes);

      // Entries as written before, checked against the model and committed
      foreach (written[key]) write_entry(shadow, key, bank_image[shadow][key]);
      check_shadow("bank after the writes", 1);
      commit_shadow("bank after the writes", 0);
      seg.pending = 0;
      finish();
    endtask

    // =========================================================================
    // Packet start in the strobe beat, CMD write to the old bank 1 to
    // STAMP_LAG + 1 cycles after the strobe, then writes until one is accepted
    // =========================================================================
    task automatic test_lag_write();
      int                 epoch;
      int                 active;
      longint             beat;
      longint             strobe;
      longint             accepted;
      longint             rise;
      longint             drain_min = -1;
      longint             drain_max = -1;
      int                 probes;
      int unsigned        first_seq;
      int unsigned        lag_key;
      int unsigned        probe_key;
      bit          [31:0] entry;
      bit          [31:0] value;
      nwl_apb_req         req;
      two_banks_enabled();
      lag_key   = table_cmd(CMD_TABLE_PORT, 0, 0, 0, PROBE_PORT) & CMD_KEY_MASK;
      probe_key = table_cmd(CMD_TABLE_PORT, 0, 0, 0, LAG_PORT) & CMD_KEY_MASK;

      for (int distance = 1; distance <= STAMP_LAG + 1; distance++) begin
        bit pin = distance[0];
        int start_seg = (distance - 1) % SEG_COUNT;
        wait_commit_done("before the strobe");
        read_epoch(epoch, active);
        if (distance > 1) check_shadow("bank written after the last drain", 1);
        entry = bank_image[active][lag_key][31:0];
        write_reg(REG_DATA0, ~entry & PORT_ENTRY_MASK);
        arm_action(CACT_COMMIT, nwl_model_crc(1 - active));

        // One packet, its start in the strobe beat
        beat = base_segment() / SEG_COUNT + 4;
        first_seq = rx.next_seq;
        seg.place_run(packet(64), beat * SEG_COUNT + start_seg);
        epoch_of_seq[first_seq] = epoch & 8'hFF;
        strobe = beat;
        if (pin) pin_at(strobe);
        else local_strobe_at(strobe - 1);

        // Changed entry written to the old bank, rejected
        req = apb_req(1, REG_CMD, port_cmd(active, 1));
        apb_at(req, strobe + distance, PIN_NONE);
        if (!req.slverr)
          nwl_log::error($sformatf(
                         "CMD write to the old bank %0d cycles after the strobe accepted", distance
                         ));
        if (done_at(strobe + distance))
          nwl_log::error($sformatf("o_commit_done high %0d cycles after the strobe", distance));
        expect_equal("starts in the strobe beat", trace_starts[int'(strobe%TRACE_CYCLES)], 1);

        // Writes of another entry, unchanged, until the old bank is released
        write_reg(REG_DATA0, bank_image[active][probe_key][31:0]);
        probes   = 0;
        accepted = -1;
        while (accepted < 0 && env.cycle < strobe + DRAIN_LIMIT + 20) begin
          req = apb_req(1, REG_CMD, table_cmd(CMD_TABLE_PORT, active, 1, 0, LAG_PORT));
          apb.access(req);
          probes++;
          if (!req.slverr) accepted = req.setup_cycle;
        end
        if (accepted < 0) begin
          nwl_log::error($sformatf(
                         "old bank not writable %0d cycles after the strobe", env.cycle - strobe));
        end else begin
          rise = strobe + 1;
          while (rise < accepted && !done_at(rise)) rise++;
          if (accepted < strobe + 1 + STAMP_LAG)
            nwl_log::error($sformatf(
                           "write accepted %0d cycles after the strobe, inside the stamp lag",
                           accepted - strobe
                           ));
          if (accepted < strobe + STEPS_EXIT_MIN)
            nwl_log::error($sformatf(
                           "write accepted %0d cycles after the strobe, before the packet of the strobe beat left the steps",
                           accepted - strobe
                           ));
          if (accepted - strobe > DRAIN_LIMIT)
            nwl_log::error($sformatf(
                           "write accepted %0d cycles after the strobe, limit %0d",
                           accepted - strobe,
                           DRAIN_LIMIT
                           ));
          if (drain_min < 0 || rise - strobe < drain_min) drain_min = rise - strobe;
          if (rise - strobe > drain_max) drain_max = rise - strobe;
        end
        expect_status(commit_word(1, CACT_COMMIT, REASON_NONE), "strobe with a start in its beat");
        expect_epoch(epoch + 1, 1 - active, "strobe with a start in its beat");

        // The rejected write left the entry as it was
        port_read(active, value);
        expect_equal("port entry of the old bank after the rejected write", value,
                     entry & PORT_ENTRY_MASK);
        wait_sent();
        wait_results();
        epochs_all_seen($sformatf("distance %0d", distance));
        $display("METRIC test=%s distance=%0d probes=%0d accepted=%0d", name, distance, probes,
                 accepted - strobe);
      end
      $display("METRIC test=%s drain_min=%0d drain_max=%0d", name, drain_min, drain_max);
      finish();
    endtask
  endclass

endpackage
