// =============================================================================
// nwl_tb_test_pkg.sv : Top-level test scenarios
// =============================================================================

package nwl_tb_test_pkg;
  import nwl_pkg::*;
  import nwl_tb_pkg::*;
  import nwl_tb_regs_pkg::*;

  import "DPI-C" function int nwl_rand_depth_load(input string path);
  import "DPI-C" function int nwl_rand_depth(
    input bit [1023:0] window,
    input int          win_len,
    input int          long_pkt,
    input int          port
  );
  import "DPI-C" function int nwl_rand_csum_kind();
  import "DPI-C" function int nwl_rand_csum_fix(
    inout bit [1023:0] window,
    input int          win_len,
    input int          long_pkt,
    input int          port
  );

  localparam int RAND_LEN_MIN = 64;
  localparam int RAND_LEN_MAX = 300;
  localparam int RAND_PACKETS = 3000;
  localparam int DEPTH_MAX = 12;
  localparam int EDGE_BLOCKS = 60;
  localparam int BP_PACKETS = 6000;
  localparam int BP_PHASES = 6;
  localparam int TUNNEL_LEN_MIN = 112;
  localparam int TUNNEL_CASE_PCT = 10;
  localparam int INFLIGHT_POLLS = 200;
  localparam int INFLIGHT_LAG = 8;
  localparam int HELD_PACKETS = 40;
  localparam int TC_DATA_WORDS = 3;
  localparam int PORT_DATA_WORDS = 1;
  localparam int COMMIT_ROUNDS = 500;
  localparam int LONG_LEN_MIN = 128;
  localparam int LONG_LEN_MAX = 256;
  localparam int LONG_SHORT_LEN = 64;
  localparam int LONG_SHORT_PCT = 10;
  localparam int LONG_TUNNEL_PCT = 95;
  localparam int LONG_STEP11_PCT = 40;
  localparam int LONG_STAMP_PCT = 30;
  localparam int LONG_REWRITE_PCT = 30;
  localparam int LONG_REWRITE_MAX = 2;
  localparam int LONG_COMMIT_ROUNDS = 300;
  localparam int NWL_VERSION_LAST = 255;
  localparam int PROBE_LIMIT = 400;

  // APB transfers set up in reset: the transfers presented, the reset lengths,
  // the port entry that their CMD write aims at (port 5 of bank 1, the shadow
  // bank after reset) and the microcode words written by a CMD write that
  // completes in the first reset cycle, as {index, step} of bank 1
  localparam int RESET_SETUP_OPS = 8;
  localparam int RESET_SETUP_OP_CMD = 6;
  localparam int RESET_SETUP_OP_CHECK = 7;
  localparam int RESET_LEN_MIN = 2;
  localparam int RESET_LEN_MAX = 5;
  localparam bit [31:0] RESET_PORT_CMD = 32'h0000_0506;
  localparam bit [8:0] RESET_UCODE_WORDS[3] = '{9'h000, 9'h095, 9'h0FB};

  // Window FIFO drops under commits: bursts of four starts a beat, which
  // fill the FIFO after WFIFO_DEPTH / 2 beats, and strobes placed around them
  localparam int DROP_ROUNDS = 40;
  localparam int DROP_BURST_MIN = 24;
  localparam int DROP_BURST_MAX = 40;
  localparam int DROP_FILL_BEATS = WFIFO_DEPTH / (MAX_STARTS - ENGINE_COUNT);
  localparam int DROP_EDGE = 3;
  localparam int DROP_GAP = 20;
  localparam int DROP_TAIL = 8;
  localparam int DROP_SECOND_MIN = 12;
  localparam int DROP_SECOND_MAX = 60;
  localparam int DROP_REVERT_PCT = 20;
  localparam int DROP_SECOND_PCT = 35;
  localparam int DROP_LOCAL_PCT = 25;
  localparam int DROP_SENSITIVE_PCT = 10;

  // CMD reads set up in the first cycle after a short reset. A step table
  // read takes four wait states (Design Description, section 3.5).
  localparam int RESET_READ_ENTRIES = 6;
  localparam int RESET_READ_ROUNDS = 18;
  localparam int RESET_LENGTH_MAX = 3;
  localparam int STEP_READ_WAITS = 4;
  localparam int UC_ENTRY_BITS = 384;
  localparam int TC_ENTRY_BITS = 87;

  class nwl_test;
    nwl_env               env;
    nwl_seg_driver        seg;
    nwl_rx_ref            rx;
    nwl_scoreboard        sb;
    nwl_apb_driver        apb;
    string                name;
    string                program_path;
    string                case_list;
    bit                   contract_break;
    bit                   allow_win_drop;
    bit                   allow_res_drop;
    int unsigned          seed;
    bit                   toggle_run;
    bit                   toggle_busy;
    bit                   reset_read_busy;
    int                   inflight_reads;

    // Microcode read errors expected since reset, set by the ECC tests
    longint               ecc_corr_reads;
    longint               ecc_uncorr_reads;
    bit [31:0]            ecc_irq;
    bit [31:0]            ecc_log;

    // Table entries as written, by bank and CMD key, and the staging registers
    bit [TBL_DATA_BITS-1:0] bank_image[BANK_COUNT][int unsigned];
    bit [31:0]            data_regs[TBL_DATA_WORDS];
    bit [31:0]            list_regs[TBL_DATA_WORDS];

    function new(virtual nwl_tb_if vif);
      seed = 1;
      if (!$value$plusargs("TEST=%s", name)) name = "";
      void'($value$plusargs("SEED=%d", seed));
      if (!$value$plusargs("PROG=%s", program_path)) program_path = "";
      if (!$value$plusargs("CASES=%s", case_list)) case_list = "";
      contract_break = $test$plusargs("nwl_contract_break");
      make_env(vif);
    endfunction

    // Environment from the seed, and the handles of its parts
    function void make_env(virtual nwl_tb_if vif);
      env = new(vif, {32'h4E57_4C00, seed});
      env.test_name = name;
      seg = env.seg;
      rx = env.rx;
      sb = env.sb;
      apb = env.apb;
    endfunction

    // =========================================================================
    // Entry
    // =========================================================================
    task run();
      bit break_test;
      $display("test %s seed %0d program %s", name, seed, program_path);
      break_test = name inside {"fifth_start", "open_start", "wait_timeout", "orphan",
                                "win_overflow", "break_mix", "win_overflow_commit",
                                "wdrop_lanes", "wdrop_bp", "wdrop_commit", "wdrop_long",
                                "long_cut", "break_edges"};
      if (break_test != contract_break)
        nwl_log::error(
            $sformatf(
            "+nwl_contract_break is %0s for test %s", contract_break ? "set" : "missing", name));

      fork
        env.run_cycles();
      join_none
      env.reset_window(0, 10);
      env.sync();
      env.wait_cycles(12);

      case (name)
        "linerate64", "linerate64_std": test_linerate(64, 200_000);
        "linerate65", "linerate65_std": test_linerate(65, 200_000);
        "align": test_align();
        "random_sizes": test_random_sizes();
        "backpressure": test_backpressure();
        "res_overflow": test_res_overflow();
        "gap_saturate": test_gap_saturate();
        "win_overflow": test_win_overflow();
        "fifth_start": test_fifth_start();
        "open_start": test_open_start();
        "wait_timeout": test_wait_timeout();
        "orphan": test_orphan();
        "break_mix": test_break_mix();
        "reset_traffic": test_reset_traffic();
        "apb_reset_setup": test_apb_reset_setup();
        "parse_toggle": test_parse_toggle();
        "regs": test_regs();
        "exc", "cases_simple", "cases_tunnel12", "map", "cases_std": test_cases();
        "scapy_simple", "scapy_tunnel12", "scapy_std": test_scapy();
        "cases_csum", "cases_std_csum": test_cases();
        "scapy_csum": test_scapy();
        "random_csum": test_random_prog();
        "random_prog", "random_prog_1", "random_prog_2", "random_prog_3", "random_prog_4",
            "random_prog_5", "random_stride_1", "random_stride_2", "random_stride_3":
        test_random_prog();
        "contract_burst", "contract_burst_std", "contract_toggle", "contract_bp",
            "contract_queue_limit":
        test_contract_burst();
        "random_prog_bp", "random_prog_bp_2", "random_deep_bp", "tunnel12_bp":
        test_random_prog_bp();
        "resume_rate": test_resume_rate();
        "reset_bp": test_reset_bp();
        "reset_burst": test_reset_burst();
        "apb_reset_cmd_read": test_apb_reset_cmd_read();
        "prog_swap": test_prog_swap();
        "inflight_exc": test_inflight_exc();
        "commit_random64": test_commit_random(64);
        "commit_random65": test_commit_random(65);
        "commit_random_long": test_commit_random(LONG_LEN_MIN, 1);
        "win_overflow_commit": test_win_overflow_commit();
        default: begin
          bit found;
          run_extra(found);
          if (!found) nwl_log::error($sformatf("unknown test '%s'", name));
        end
      endcase
      env.stopped = 1;
      env.report();
    endtask

    // Tests of a derived class
    virtual task run_extra(output bit found);
      found = 0;
    endtask

    // =========================================================================
    // Helpers
    // =========================================================================
    task automatic write_reg(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit slverr;
      apb.write(addr, data, slverr, strb);
      if (slverr) nwl_log::error($sformatf("write %08h to %03h answered with PSLVERR", data, addr));
    endtask

    task automatic read_reg(bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      apb.read(addr, data, slverr);
      if (slverr) nwl_log::error($sformatf("read of %03h answered with PSLVERR", addr));
    endtask

    task automatic expect_reg(bit [11:0] addr, bit [31:0] value, string what);
      bit [31:0] data;
      read_reg(addr, data);
      if (data != value)
        nwl_log::error($sformatf("%s reads %08h, expected %08h", what, data, value));
    endtask

    function void expect_equal(string what, longint seen, longint expected);
      if (seen != expected)
        nwl_log::error($sformatf("%s is %0d, expected %0d", what, seen, expected));
    endfunction

    // =========================================================================
    // Table replacement procedure
    // =========================================================================
    function int entry_words(bit [31:0] command);
      case (command[1:0])
        2'd0: return TBL_DATA_WORDS;
        2'd1: return TC_DATA_WORDS;
        default: return PORT_DATA_WORDS;
      endcase
    endfunction

    // Writes the model's APB list to the given bank and records every entry
    // as the staging registers held it when CMD was written
    task automatic write_list(int bank, output int entries);
      int addr;
      int data;
      bit slverr;
      entries = 0;
      for (int i = 0; i < nwl_model_apb_len(); i++) begin
        nwl_model_apb_op(i, addr, data);
        if (addr == int'(REG_CMD)) begin
          bit [TBL_DATA_BITS-1:0] words = '0;
          if (data[2] != bank[0] || !data[3])
            nwl_log::error($sformatf("model APB op %0d is CMD %08h, expected a write to bank %0d", i,
                                     data, bank));
          for (int w = 0; w < entry_words(data); w++) words[w*32+:32] = data_regs[w];
          bank_image[bank][data & CMD_KEY_MASK] = words;
          entries++;
        end else if (addr >= int'(REG_DATA0) && addr < int'(REG_DATA0) + 4 * TBL_DATA_WORDS) begin
          data_regs[(addr-int'(REG_DATA0))/4] = data;
        end else begin
          nwl_log::error($sformatf("model APB op %0d writes %03h", i, addr));
        end
        apb.write(12'(addr), data, slverr);
        if (slverr) nwl_log::error($sformatf("table write %0d to %03h rejected", i, addr));
      end
    endtask

    // One entry from its recorded words
    task automatic write_entry(int bank, int unsigned key, bit [TBL_DATA_BITS-1:0] words);
      bit [31:0] command = key | (bank[0] ? CMD_BANK : 0) | CMD_WRITE;
      for (int w = 0; w < entry_words(command); w++) begin
        write_reg(REG_DATA0 + 12'(4 * w), words[w*32+:32]);
        data_regs[w] = words[w*32+:32];
      end
      write_reg(REG_CMD, command);
      bank_image[bank][key] = words;
    endtask

    // Every entry of the bank, through the model's list
    task automatic load_bank(string path, int bank);
      int entries;
      if (path == "") begin
        nwl_log::error("no program given (+PROG)");
        return;
      end
      if (nwl_model_load_bank(bank, path) != 0) begin
        nwl_log::error($sformatf("program %s could not be loaded by the model", path));
        return;
      end
      write_list(bank, entries);
      expect_equal($sformatf("entries written to bank %0d", bank), entries, CHECK_ENTRIES);
    endtask

    // ID read whose setup phase is the first cycle after reset
    task automatic read_after_reset(longint first_high);
      bit [31:0] value;
      bit        slverr;
      apb.commit_at = first_high;
      while (env.cycle < first_high - 1) env.wait_cycles(1);
      apb.read(REG_ID, value, slverr);
      if (slverr || value != ID_VALUE)
        nwl_log::error($sformatf(
                       "ID read in the first cycle after reset: %08h, PSLVERR %b", value, slverr));
    endtask

    // Optional rewrite of the model's bank, then a new version stamp. The long
    // mix starts from the program and writes only the changed entries.
    task automatic rewrite_stamp(int bank, bit rewrite, int count, bit legal, int version,
                                 bit long_mix, inout longint illegal, output int entries);
      if (long_mix && nwl_model_load_bank(bank, program_path) != 0)
        nwl_log::error($sformatf("program %s could not be loaded by the model", program_path));
      if (rewrite) begin
        if (nwl_model_rewrite(bank, int'(env.rng.below(32'h7FFF_FFFF)), count, int'(legal)) < 0)
          nwl_log::error("model rewrite failed");
        if (!long_mix) write_list(bank, entries);
        if (!legal) illegal++;
      end
      if (nwl_model_version(bank, version) < 0)
        nwl_log::error($sformatf("model version stamp %0d failed", version));
      if (!long_mix) begin
        write_list(bank, entries);
      end else begin
        void'(nwl_model_list_bank(bank));
        write_changes(bank, entries);
      end
    endtask

    // Only the entries in which the program differs from the bank as written
    task automatic load_changes(string path, int bank, output int entries);
      entries = 0;
      if (nwl_model_load_bank(bank, path) != 0) begin
        nwl_log::error($sformatf("program %s could not be loaded by the model", path));
        return;
      end
      write_changes(bank, entries);
    endtask

    // Entries of the model's list that differ from the bank as written
    function void list_changes(int bank, output int unsigned keys[$],
                               output bit [TBL_DATA_BITS-1:0] images[$]);
      int addr;
      int data;
      keys.delete();
      images.delete();
      for (int i = 0; i < nwl_model_apb_len(); i++) begin
        nwl_model_apb_op(i, addr, data);
        if (addr == int'(REG_CMD)) begin
          bit [TBL_DATA_BITS-1:0] words = '0;
          int unsigned key = data & CMD_KEY_MASK;
          for (int w = 0; w < entry_words(data); w++) words[w*32+:32] = list_regs[w];
          if (!bank_image[bank].exists(key) || bank_image[bank][key] != words) begin
            keys.push_back(key);
            images.push_back(words);
          end
        end else begin
          list_regs[(addr-int'(REG_DATA0))/4] = data;
        end
      end
    endfunction

    // Only those entries written, in the order of the list
    task automatic write_changes(int bank, output int entries);
      int unsigned            keys   [$];
      bit [TBL_DATA_BITS-1:0] images [$];
      list_changes(bank, keys, images);
      foreach (keys[i]) write_entry(bank, keys[i], images[i]);
      entries = keys.size();
    endtask

    // Entries in which bank dst differs from bank src, copied over
    task automatic copy_entries(int dst, int src, output int entries);
      entries = 0;
      foreach (bank_image[src][key]) begin
        if (!bank_image[dst].exists(key) || bank_image[dst][key] != bank_image[src][key]) begin
          write_entry(dst, key, bank_image[src][key]);
          entries++;
        end
      end
    endtask

    // Check of the shadow bank, every result register against the model
    task automatic run_check(output bit [31:0] status, output bit [31:0] crc);
      nwl_apb_req req = new();
      bit [31:0]  expected;
      longint     first;
      int         bank = int'(env.cref.shadow());
      int         rule;
      int         step;
      int         index;
      int         pass;
      status = 0;
      crc = 0;
      req.write = 1;
      req.addr = REG_CHECK_CTRL;
      req.wdata = CHECK_START;
      req.strb = 4'hF;
      apb.access(req);
      if (req.slverr) begin
        nwl_log::error($sformatf("check start of bank %0d refused", bank));
        return;
      end
      first = req.setup_cycle + 1;

      // BUSY from the cycle after the first access cycle, DONE exactly
      // CHECK_CYCLES after it
      read_reg(REG_CHECK_STATUS, status);
      if (!status[0]) nwl_log::error($sformatf("CHECK_STATUS %08h just after a check start", status));
      while (env.cycle < first + CHECK_CYCLES - 6) env.wait_cycles(1);
      for (int i = 0; i < 12 && !status[1]; i++) read_reg(REG_CHECK_STATUS, status);
      read_reg(REG_CHECK_CRC, crc);

      pass = nwl_model_check(bank, rule, step, index);
      expected = {15'h0, pass == 1 ? 5'h0 : 5'(index), pass == 1 ? 4'h0 : 4'(step),
                  pass == 1 ? 4'h0 : 4'(rule), bank[0], pass == 1, 2'b10};
      if (status != expected)
        nwl_log::error($sformatf("CHECK_STATUS %08h of bank %0d, model expects %08h", status, bank,
                                 expected));
      if (crc != nwl_model_crc(bank))
        nwl_log::error($sformatf("CHECK_CRC %08h of bank %0d, model CRC %08h", crc, bank,
                                 nwl_model_crc(bank)));
    endtask

    task automatic arm(int action, bit [31:0] crc);
      write_reg(REG_COMMIT_CRC, crc);
      write_reg(REG_COMMIT_CTRL, 32'(action));
    endtask

    // Local strobe, in the first access cycle of the write
    task automatic strobe_local();
      write_reg(REG_COMMIT_CTRL, COMMIT_STROBE);
    endtask

    // i_commit high for one cycle, delay cycles after the current one
    task automatic strobe_pin(int delay = 1);
      longint at = env.cycle + ((delay < 1) ? 1 : delay);
      apb.commit_at = at;
      while (env.cycle < at) env.wait_cycles(1);
    endtask

    task automatic strobe();
      if (env.rng.percent(50)) strobe_local();
      else strobe_pin(env.rng.range(1, 3));
    endtask

    task automatic expect_commit(bit accepted, int reason);
      bit [31:0] value;
      read_reg(REG_COMMIT_STATUS, value);
      if (!value[0] || value[1] != accepted || int'(value[7:4]) != reason)
        nwl_log::error($sformatf("COMMIT_STATUS %08h, expected accepted %0d reason %0d", value,
                                 accepted, reason));
    endtask

    // o_commit_done high, so the shadow bank can be written
    task automatic wait_done();
      bit [31:0] value = 0;
      for (int i = 0; i < 400 && !value[1]; i++) read_reg(REG_STATUS, value);
      if (!value[1]) nwl_log::error("STATUS.DONE stays low");
    endtask

    // Write the shadow bank, check it and commit it
    task automatic commit_program(string path);
      bit [31:0] status;
      bit [31:0] crc;
      int        bank;
      wait_done();
      bank = int'(env.cref.shadow());
      load_bank(path, bank);
      run_check(status, crc);
      if (!status[2])
        nwl_log::error($sformatf("program %s fails the check: rule %0d step %0d index %0d", path,
                                 status[7:4], status[11:8], status[16:12]));
      arm(CACT_COMMIT, nwl_model_crc(bank));
      strobe();
      expect_commit(1, REASON_NONE);
    endtask

    // Return to the image of the shadow bank
    task automatic revert();
      arm(CACT_REVERT, 0);
      strobe();
      expect_commit(1, REASON_NONE);
    endtask

    task automatic enable();
      write_reg(REG_CTRL, 32'h1);
    endtask

    task automatic start_program();
      commit_program(program_path);
      enable();
      wait_done();
      expect_reg(REG_STATUS, STATUS_PARSE_EN | STATUS_DONE, "STATUS after enable");
    endtask

    function void profile(int size_low, int size_high);
      seg.size_min = size_low;
      seg.size_max = size_high;
      seg.small_pct = 0;
      seg.short_pct = 0;
      seg.jumbo_pct = 0;
      seg.align = -1;
      seg.line_rate = 1;
      seg.contract = 1;
      seg.idle_pct = 0;
      seg.idle_beat_pct = 0;
      seg.error_pct = 0;
      seg.garbage = 0;
    endfunction

    task automatic wait_sent();
      while (seg.busy(env.cycle)) env.wait_cycles(1);
    endtask

    task automatic traffic(int count);
      seg.pending += count;
      wait_sent();
    endtask

    task automatic wait_results();
      int limit = 0;
      while (sb.live > 0 && limit < 20_000) begin
        env.wait_cycles(1);
        limit++;
      end
      if (sb.live > 0) nwl_log::error($sformatf("%0d results still missing", sb.live));
    endtask

    // Packet placed by the profile from the test thread
    task automatic send(nwl_packet pkt);
      while (seg.next_free > (env.cycle + LOOKAHEAD_BEATS) * SEG_COUNT) env.wait_cycles(1);
      seg.place_auto(pkt, env.cycle + 2);
    endtask

    function longint base_segment();
      return (seg.free_beat(env.cycle) + 1) * SEG_COUNT;
    endfunction

    function nwl_packet packet(int len);
      return seg.gen.make(len, int'(env.rng.below(PORT_COUNT)));
    endfunction

    // Trailing packets reveal losses at the end of the run
    task automatic drain();
      wait_sent();
      env.mon.mode = READY_HIGH;
      rx.loss_allowed = 0;
      profile(64, 128);
      traffic(8);
      for (int limit = 0; sb.pending.size() > 0 && limit < 20_000; limit++) env.wait_cycles(1);
      if (sb.pending.size() > 0)
        nwl_log::error($sformatf("%0d packets unaccounted at the end", sb.pending.size()));
    endtask

    // Offered start rate must reach the line rate
    function void line_rate_check(real target);
      real rate = real'(rx.starts_total - 1) / real'(rx.last_start_beat - rx.first_start_beat);
      if (rate < 0.995 * target)
        nwl_log::error($sformatf("offered %0.4f starts per beat, line rate is %0.4f", rate, target
                       ));
    endfunction

    task automatic step_done(string step);
      wait_sent();
      env.wait_cycles(8);
      check_counters(step);
    endtask

    // Receive counters against the reference after a directed step
    task automatic check_counters(string step);
      bit [31:0] value;
      read_reg(REG_CNT_STARTS, value);
      expect_equal({step, ": CNT_STARTS"}, value, 32'(rx.starts));
      read_reg(REG_CNT_START_DROP, value);
      expect_equal({step, ": CNT_START_DROP"}, value, 32'(rx.start_drops));
      read_reg(REG_CNT_RX_BREAK, value);
      expect_equal({step, ": CNT_RX_BREAK"}, value, 32'(rx.rx_breaks));
      read_reg(REG_CNT_ORPHAN, value);
      expect_equal({step, ": CNT_ORPHAN"}, value, 32'(rx.orphans));
    endtask

    task automatic end_checks();
      bit [31:0] value;
      bit [31:0] win_drops;
      bit [31:0] res_drops;
      bit [31:0] irq_expected;

      read_reg(REG_CNT_STARTS, value);
      expect_equal("CNT_STARTS", value, 32'(rx.starts));
      read_reg(REG_CNT_START_DROP, value);
      expect_equal("CNT_START_DROP", value, 32'(rx.start_drops));
      read_reg(REG_CNT_RX_BREAK, value);
      expect_equal("CNT_RX_BREAK", value, 32'(rx.rx_breaks));
      read_reg(REG_CNT_ORPHAN, value);
      expect_equal("CNT_ORPHAN", value, 32'(rx.orphans));
      read_reg(REG_CNT_WIN_DROP, win_drops);
      read_reg(REG_CNT_RES_DROP, res_drops);
      if (!allow_win_drop) expect_equal("CNT_WIN_DROP", win_drops, 0);
      if (!allow_res_drop) expect_equal("CNT_RES_DROP", res_drops, 0);
      expect_equal("packets lost by gap against the drop counters", sb.lost_since_reset,
                   rx.start_drops + win_drops + res_drops);

      wait_done();
      counter_checks();
      irq_expected = rx.irq_expected() | env.cref.irq | ecc_irq;
      if (win_drops != 0) irq_expected |= IRQ_WIN_DROP;
      if (res_drops != 0) irq_expected |= IRQ_RES_DROP;
      expect_reg(REG_IRQ_STATUS, irq_expected, "IRQ_STATUS");
      expect_reg(REG_INFLIGHT, 0, "INFLIGHT after the run");
      expect_reg(REG_STATUS, {31'h0, apb.parse_en} | STATUS_DONE, "STATUS");
      expect_reg(REG_EPOCH, {23'h0, env.cref.epoch[0], env.cref.epoch}, "EPOCH");
      expect_reg(REG_COMMIT_STATUS, {24'h0, env.cref.last_reason, env.cref.last_action,
                                     env.cref.last_accepted, env.cref.seen}, "COMMIT_STATUS");
      expect_reg(REG_COMMIT_SEQ, env.cref.commit_seq, "COMMIT_SEQ");
      expect_reg(REG_ECC_LOG, ecc_log, "ECC_LOG");

      // Interrupt line follows status and enable
      write_reg(REG_IRQ_ENABLE, IRQ_ALL);
      env.wait_cycles(2);
      if (env.vif.irq != (irq_expected != 0))
        nwl_log::error($sformatf(
                       "o_irq is %b with IRQ_STATUS %02h enabled", env.vif.irq, irq_expected));
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      ecc_irq = 0;
      env.wait_cycles(2);
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing");
      if (env.vif.irq) nwl_log::error("o_irq stays high after IRQ_STATUS was cleared");
      write_reg(REG_IRQ_ENABLE, 0);

      $display(
          "counters: starts %0d start_drop %0d rx_break %0d orphan %0d win_drop %0d res_drop %0d",
          rx.starts, rx.start_drops, rx.rx_breaks, rx.orphans, win_drops, res_drops);
    endtask

    // ECC expectations of a derived class, taken after the traffic has drained
    virtual function void ecc_update();
    endfunction

    // Result, ECC and strobe counters after the traffic has drained, against
    // the testbench's own counts since reset
    task automatic counter_checks();
      bit [31:0] value;
      longint    kinds = 0;
      ecc_update();
      read_reg(REG_CNT_RESULTS, value);
      expect_equal("CNT_RESULTS", value, 32'(env.results_out));
      for (int k = 0; k < KIND_COUNT; k++) begin
        read_reg(REG_CNT_KIND0 + 12'(4 * k), value);
        expect_equal($sformatf("CNT_KIND%0d", k), value, 32'(env.kind_out[k]));
        kinds += env.kind_out[k];
      end
      expect_equal("results of an exception kind above 10", kinds, env.results_out);
      read_reg(REG_CNT_ECC_CORR, value);
      expect_equal("CNT_ECC_CORR", value, 32'(ecc_corr_reads));
      read_reg(REG_CNT_ECC_UNCORR, value);
      expect_equal("CNT_ECC_UNCORR", value, 32'(ecc_uncorr_reads));
      read_reg(REG_CNT_COMMIT, value);
      expect_equal("CNT_COMMIT", value, 32'(env.cref.cnt_commit));
      read_reg(REG_CNT_REVERT, value);
      expect_equal("CNT_REVERT", value, 32'(env.cref.cnt_revert));
      read_reg(REG_CNT_REFUSED, value);
      expect_equal("CNT_REFUSED", value, 32'(env.cref.cnt_refused));
      $display("counters: results %0d ecc_corr %0d ecc_uncorr %0d commit %0d revert %0d refused %0d",
               env.results_out, ecc_corr_reads, ecc_uncorr_reads, env.cref.cnt_commit,
               env.cref.cnt_revert, env.cref.cnt_refused);
    endtask

    // =========================================================================
    // Line rate
    // =========================================================================
    task automatic test_linerate(int size, int count);
      env.cycle_limit = 400_000;
      start_program();
      sb.latency_check = 1;
      sb.fixed_check = 1;
      sb.depth_by_model = 1;
      profile(size, size);
      traffic(count);
      line_rate_check(156.25 / real'(size + FRAME_OVERHEAD));
      drain();
      sb.depth_latency_report(name, 1);
      end_checks();
    endtask

    // =========================================================================
    // Every start alignment
    // =========================================================================
    task automatic test_align();
      int sizes[14] = '{64, 65, 96, 97, 127, 128, 129, 160, 192, 255, 256, 257, 300, 1518};
      env.cycle_limit = 200_000;
      start_program();
      sb.latency_check = 1;
      profile(64, 64);
      seg.line_rate = 0;
      for (int a = 0; a < SEG_COUNT; a++) begin
        seg.align = a;
        foreach (sizes[i]) repeat (2) send(packet(sizes[i]));
      end
      wait_sent();
      profile(64, 400);
      seg.align = SEG_COUNT;
      traffic(800);
      drain();
      end_checks();
    endtask

    // =========================================================================
    // Random sizes, idle segments and MAC errors inside the contract
    // =========================================================================
    task automatic test_random_sizes();
      env.cycle_limit = 300_000;
      start_program();
      sb.latency_check = 1;
      profile(64, 1518);
      seg.small_pct = 10;
      seg.jumbo_pct = 2;
      seg.idle_pct = 15;
      seg.idle_beat_pct = 3;
      seg.error_pct = 3;
      seg.garbage = 1;
      traffic(6000);
      seg.line_rate = 0;
      profile(64, 200);
      seg.idle_pct = 20;
      seg.garbage  = 1;
      traffic(3000);
      drain();
      end_checks();
    endtask

    // =========================================================================
    // Random ready
    // =========================================================================
    task automatic test_backpressure();
      int percent[5] = '{90, 70, 50, 30, 95};
      env.cycle_limit = 300_000;
      start_program();
      allow_res_drop  = 1;
      rx.loss_allowed = 1;
      profile(64, 512);
      seg.small_pct = 30;
      seg.idle_pct  = 5;
      seg.garbage   = 1;
      env.mon.mode  = READY_RANDOM;
      sb.rate_log   = 1;
      foreach (percent[i]) begin
        env.mon.ready_pct = percent[i];
        traffic(3000);
      end
      drain();
      sb.check_resume_rate(name);
      end_checks();
    endtask

    // =========================================================================
    // Result FIFO overflow under long stalls
    // =========================================================================
    task automatic test_res_overflow();
      bit [31:0] value;
      env.cycle_limit = 300_000;
      start_program();
      allow_res_drop  = 1;
      rx.loss_allowed = 1;
      profile(64, 64);
      env.mon.set_stall(100, 3000, 50, 400);
      sb.rate_log = 1;
      traffic(20_000);
      drain();
      sb.check_resume_rate(name);
      read_reg(REG_CNT_RES_DROP, value);
      if (value == 0) nwl_log::error("no result was dropped, so the overflow was not reached");
      if (sb.lost == 0) nwl_log::error("no gap was seen under result FIFO overflow");
      end_checks();
    endtask

    // =========================================================================
    // Gap saturation after a very long stall
    // =========================================================================
    task automatic test_gap_saturate();
      env.cycle_limit = 300_000;
      start_program();
      allow_res_drop  = 1;
      rx.loss_allowed = 1;
      profile(64, 64);
      env.mon.mode = READY_RANDOM;
      env.mon.ready_pct = 0;
      seg.pending = 1_000_000;
      env.wait_cycles(45_000);
      env.mon.mode = READY_HIGH;
      env.wait_cycles(2_000);
      seg.pending = 0;
      drain();
      if (sb.lost < GAP_MAX)
        nwl_log::error($sformatf("only %0d packets lost, gap cannot saturate", sb.lost));
      end_checks();
    endtask

    // =========================================================================
    // Window FIFO overflow: four starts every beat
    // =========================================================================
    task automatic test_win_overflow();
      bit [31:0] value;
      env.cycle_limit = 200_000;
      start_program();
      allow_win_drop = 1;
      profile(64, 64);
      traffic(500);

      rx.loss_allowed = 1;
      seg.contract = 0;
      seg.line_rate = 0;
      traffic(800);
      env.wait_cycles(200);

      rx.loss_allowed = 0;
      profile(64, 256);
      traffic(500);
      drain();
      read_reg(REG_CNT_WIN_DROP, value);
      if (value == 0) nwl_log::error("no window was dropped, so the overflow was not reached");
      end_checks();
    endtask

    // Program loaded and traffic running ahead of the contract breaks
    task automatic break_setup();
      env.cycle_limit = 200_000;
      start_program();
      profile(64, 300);
      traffic(300);
    endtask

    // =========================================================================
    // Fifth start in a beat and surplus windows
    // =========================================================================
    task automatic test_fifth_start();
      longint base;
      nwl_packet pkt;
      break_setup();

      // Five to eight one-segment packets in a beat
      for (int count = 5; count <= SEG_COUNT; count++) begin
        base = base_segment();
        for (int i = 0; i < count; i++) seg.place_run(packet(env.rng.range(1, 32)), base + i);
        step_done($sformatf("%0d one-segment starts in a beat", count));
      end

      // Dropped fifth and sixth starts with segments of their own
      base = base_segment();
      for (int i = 0; i < 4; i++) seg.place_run(packet(env.rng.range(1, 32)), base + i);
      seg.place_run(packet(env.rng.range(65, 96)), base + 4);
      seg.place_run(packet(env.rng.range(1, 32)), base + 7);
      step_done("dropped fifth and sixth starts with segments of their own");

      // Dropped fifth start continuing into the next beat
      base = base_segment();
      for (int i = 0; i < 4; i++) seg.place_run(packet(env.rng.range(1, 32)), base + i);
      seg.place_run(packet(env.rng.range(97, 128)), base + 6);
      seg.place_run(packet(64), base + 10);
      step_done("dropped fifth start continuing into the next beat");

      // Pending window plus four starts: one surplus window
      base = base_segment();
      for (int i = 0; i < 3; i++) seg.place_run(packet(env.rng.range(1, 32)), base + i);
      seg.place_run(packet(env.rng.range(97, 128)), base + 5);
      for (int i = 9; i < 13; i++) seg.place_run(packet(env.rng.range(1, 32)), base + i);
      step_done("pending window plus four starts: one surplus window");

      // Pending window plus five starts: a fifth start and a surplus window
      base = base_segment();
      for (int i = 0; i < 3; i++) seg.place_run(packet(env.rng.range(1, 32)), base + i);
      seg.place_run(packet(env.rng.range(97, 128)), base + 5);
      for (int i = 9; i < 14; i++) seg.place_run(packet(env.rng.range(1, 32)), base + i);
      step_done("pending window plus five starts: a fifth start and a surplus window");

      traffic(300);
      drain();
      expect_equal("start drops in the testbench reference", rx.start_drops, 16);
      expect_equal("breaks in the testbench reference", rx.rx_breaks, 0);
      end_checks();
    endtask

    // =========================================================================
    // Start inside an open packet
    // =========================================================================
    task automatic test_open_start();
      longint base;
      break_setup();

      // One segment, then a start in the same beat
      base = base_segment();
      seg.place_run(packet(200), base, 1, 0);
      seg.place_run(packet(96), base + 1);
      step_done("one segment, then a start in the same beat");

      // Two segments, then a start in the next beat
      base = base_segment();
      seg.place_run(packet(300), base + 5, 2, 0);
      seg.place_run(packet(64), base + 8);
      step_done("two segments, then a start in the next beat");

      // Three segments across beats, then a start
      base = base_segment();
      seg.place_run(packet(300), base + 6, 3, 0);
      seg.place_run(packet(100), base + 9);
      step_done("three segments across beats, then a start");

      // Complete window of a long packet, then a start
      base = base_segment();
      seg.place_run(packet(400), base, 6, 0);
      seg.place_run(packet(64), base + 6);
      step_done("complete window of a long packet, then a start");

      // Open dropped fifth start, then a start in the next beat
      base = base_segment();
      for (int i = 0; i < 4; i++) seg.place_run(packet(env.rng.range(1, 32)), base + i);
      seg.place_run(packet(300), base + 4, 3, 0);
      seg.place_run(packet(64), base + 8);
      step_done("open dropped fifth start, then a start in the next beat");

      // Idle segments between the open packet and the start
      base = base_segment();
      seg.place_run(packet(300), base, 2, 0);
      seg.place_run(packet(64), base + 5);
      step_done("idle segments between the open packet and the start");

      traffic(300);
      drain();
      expect_equal("breaks in the testbench reference", rx.rx_breaks, 6);
      expect_equal("start drops in the testbench reference", rx.start_drops, 1);
      end_checks();
    endtask

    // =========================================================================
    // Window time-out
    // =========================================================================
    task automatic test_wait_timeout();
      longint    base;
      longint    positions[$];
      nwl_packet pkt;
      break_setup();

      // Two segments, the rest five beats later
      base = base_segment();
      positions = '{base, base + 1, base + 40, base + 41, base + 42};
      seg.place_at(packet(160), positions);
      step_done("two segments, the rest five beats later");

      // Start in segment 7, the rest six beats later
      base = base_segment();
      positions = '{base + 7, base + 48, base + 49, base + 50};
      seg.place_at(packet(128), positions);
      step_done("start in segment 7, the rest six beats later");

      // Window completing in the fourth beat after the start beat is in time
      base = base_segment();
      positions = '{
          base + 2,
          base + 3,
          base + 32,
          base + 33,
          base + 34,
          base + 35,
          base + 36,
          base + 37
      };
      seg.place_at(packet(256), positions);
      step_done("window complete at the fourth beat, fourth segment");
      base = base_segment();
      positions = '{base, base + 38, base + 39};
      seg.place_at(packet(96), positions);
      step_done("window complete at the fourth beat, end segment");

      // Three segments, the rest nine beats later
      base = base_segment();
      positions = '{base + 5, base + 6, base + 7};
      for (int i = 0; i < 16; i++) positions.push_back(base + 72 + i);
      seg.place_at(packet(600), positions);
      step_done("three segments, the rest nine beats later");

      // Short packet whose end segment comes late
      base = base_segment();
      positions = '{base + 3, base + 40};
      seg.place_at(packet(40), positions);
      step_done("short packet whose end segment comes late");

      traffic(300);
      drain();
      expect_equal("breaks in the testbench reference", rx.rx_breaks, 4);
      end_checks();
    endtask

    // =========================================================================
    // Orphan segments
    // =========================================================================
    task automatic test_orphan();
      longint base;
      break_setup();

      // Single orphan
      base = base_segment();
      seg.put_seg(base + 3, 0, 0, 0, 0, 0, env.rng.wide());
      step_done("single orphan");

      // Full beat of orphans with random end and error flags
      base = base_segment();
      for (int i = 0; i < SEG_COUNT; i++)
        seg.put_seg(base + i, 0, env.rng.percent(50), int'(env.rng.below(32)), env.rng.percent(30),
                    int'(env.rng.below(8)), env.rng.wide());
      step_done("full beat of orphans with random end and error flags");

      // Orphan end and orphan error
      base = base_segment();
      seg.put_seg(base, 0, 1, 7, 0, 2, env.rng.wide());
      seg.put_seg(base + 7, 0, 0, 0, 1, 5, env.rng.wide());
      step_done("orphan end and orphan error");

      // Orphan between two packets in one beat
      base = base_segment();
      seg.place_run(packet(64), base);
      seg.put_seg(base + 2, 0, 0, 0, 0, 1, env.rng.wide());
      seg.place_run(packet(64), base + 3);
      step_done("orphan between two packets in one beat");

      traffic(300);
      drain();
      expect_equal("orphans in the testbench reference", rx.orphans, 12);
      expect_equal("breaks in the testbench reference", rx.rx_breaks, 0);
      end_checks();
    endtask

    // =========================================================================
    // Contract breaks mixed with normal traffic
    // =========================================================================
    task automatic test_break_mix();
      longint    first;
      longint    late;
      longint    positions[$];
      nwl_packet pkt;
      int        choice;
      int        count;
      bit        cut_open;
      env.cycle_limit = 300_000;
      start_program();
      profile(64, 600);
      seg.line_rate = 0;
      seg.idle_pct  = 10;

      for (int n = 0; n < 3000; n++) begin
        while (seg.next_free > (env.cycle + LOOKAHEAD_BEATS) * SEG_COUNT) env.wait_cycles(1);
        first = seg.next_free;
        if (first < (env.cycle + 2) * SEG_COUNT) first = (env.cycle + 2) * SEG_COUNT;
        first = seg.legal_start(first);
        // A cut packet is followed by a start, so that orphan segments never
        // extend it to exactly four segments, where the long stamp is unclear.
        choice = cut_open ? 99 : int'(env.rng.below(100));
        cut_open = (choice < 12);
        positions.delete();

        if (choice < 12) begin
          // Open packet cut by the next start, never at exactly four segments
          count = env.rng.percent(50) ? env.rng.range(1, 3) : env.rng.range(5, 8);
          pkt   = packet(env.rng.range(count * SEG_BYTES + 1, 600));
          seg.place_run(pkt, first, count, 0);
        end else if (choice < 22) begin
          // Window completed after the time-out
          pkt   = packet(env.rng.range(40, 400));
          count = env.rng.range(1, (pkt.segments() < WIN_SEGS ? pkt.segments() : WIN_SEGS) - 1);
          if (pkt.segments() < 2) count = 0;
          for (int i = 0; i < count; i++) positions.push_back(first + i);
          late = ((first >> 3) + WAIT_LIMIT + 1 + env.rng.range(0, 2)) * SEG_COUNT;
          for (int i = count; i < pkt.segments(); i++) positions.push_back(late + i - count);
          if (count > 0) seg.place_at(pkt, positions);
          else seg.place_run(pkt, first);
        end else if (choice < 30) begin
          // Orphan segments
          count = env.rng.range(1, 3);
          for (int i = 0; i < count; i++) begin
            bit last = env.rng.percent(30);
            bit error = env.rng.percent(20);
            seg.put_seg(first + i, 0, last, int'(env.rng.below(32)), error, int'(env.rng.below(8)),
                        env.rng.wide());
          end
        end else if (choice < 36) begin
          // Five to eight starts in one fresh beat, once the bucket is full
          while (seg.tokens_at(env.cycle + 2) < TOKEN_CAP) env.wait_cycles(1);
          first = seg.free_beat(env.cycle) * SEG_COUNT;
          count = env.rng.range(5, SEG_COUNT);
          for (int i = 0; i < count; i++) seg.place_run(packet(env.rng.range(1, 32)), first + i);
        end else if (choice < 44) begin
          // Short packet
          seg.place_run(packet(env.rng.range(1, 63)), first);
        end else begin
          send(packet(env.rng.range(64, 600)));
        end
      end
      wait_sent();
      drain();
      $display("breaks: starts %0d start_drop %0d rx_break %0d orphan %0d", rx.starts,
               rx.start_drops, rx.rx_breaks, rx.orphans);
      if (rx.start_drops == 0 || rx.rx_breaks == 0 || rx.orphans == 0)
        nwl_log::error("the mix produced no break of some kind");
      end_checks();
    endtask

    // =========================================================================
    // Reset in mid-traffic
    // =========================================================================
    task automatic test_reset_traffic();
      longint        base;
      longint        first_high;
      longint        positions  [$];
      bit     [31:0] value;
      env.cycle_limit = 300_000;
      start_program();
      sb.latency_check = 1;
      profile(64, 600);
      seg.pending = 1_000_000;
      env.wait_cycles(1500);
      seg.pending = 0;
      wait_sent();

      // Packet open across reset, a packet inside reset, and a start in the
      // first cycle after it
      base = base_segment();
      first_high = base / SEG_COUNT + 9;
      positions = '{
          base + 3,
          base + 4,
          base + 5,
          base + 6,
          base + 7,
          base + 8,
          base + 9,
          base + 10,
          base + 11,
          base + 24,
          base + 25,
          base + 26,
          first_high * SEG_COUNT,
          first_high * SEG_COUNT + 1
      };
      seg.place_at(packet(420), positions);
      seg.place_run(packet(64), base + 40);
      seg.place_run(packet(64), first_high * SEG_COUNT + 2);
      env.reset_window(first_high - 6, 6);
      read_after_reset(first_high);
      expect_commit(0, REASON_NOT_ARMED);
      expect_equal("starts after reset in the testbench reference", rx.starts, 1);
      expect_equal("orphans after reset in the testbench reference", rx.orphans, 2);
      expect_reg(REG_CTRL, 0, "CTRL after reset");
      expect_reg(REG_STATUS, STATUS_DONE, "STATUS after reset");
      expect_reg(REG_CNT_STARTS, 1, "CNT_STARTS after reset");
      expect_reg(REG_CNT_ORPHAN, 2, "CNT_ORPHAN after reset");
      wait_results();
      expect_reg(REG_INFLIGHT, 0, "INFLIGHT after reset traffic");

      // Reload, then a second reset at a random point of running traffic,
      // while a check of the shadow bank runs
      start_program();
      profile(64, 600);
      seg.idle_pct = 10;
      seg.pending  = 1_000_000;
      env.wait_cycles(env.rng.range(600, 900));
      load_bank(program_path, int'(env.cref.shadow()));
      write_reg(REG_CHECK_CTRL, CHECK_START);
      env.reset_window(env.cycle + env.rng.range(2, 400), env.rng.range(1, 20));
      while (env.cycle < env.reset_until + 2) env.wait_cycles(1);
      expect_reg(REG_CHECK_STATUS, 0, "CHECK_STATUS after reset during a check");
      expect_reg(REG_BANK_STATUS, BANK_STATUS_RESET, "BANK_STATUS after reset during a check");
      env.wait_cycles(env.rng.range(60, 200));
      seg.pending = 0;
      wait_sent();
      wait_results();
      apb_reset_cut();

      start_program();
      profile(64, 1518);
      traffic(2000);
      drain();
      end_checks();
    endtask

    // =========================================================================
    // APB transfers cut by reset
    // =========================================================================
    // APB transfer with reset starting the given number of cycles after its
    // setup phase
    task automatic apb_cut(nwl_apb_req req, int reset_after, string what, bit in_reset,
                           bit aborted);
      env.reset_window(env.cycle + 1 + reset_after, 3);
      apb.access(req);
      if (req.in_reset != in_reset || req.aborted != aborted)
        nwl_log::error($sformatf("%s: completed in reset %0d, dropped %0d, expected %0d and %0d",
                                 what, req.in_reset, req.aborted, in_reset, aborted));
      env.wait_cycles(4);
    endtask

    function nwl_apb_req apb_req(bit write, bit [11:0] addr, bit [31:0] data);
      nwl_apb_req req = new();
      req.write = write;
      req.addr  = addr;
      req.wdata = data;
      req.strb  = 4'hF;
      return req;
    endfunction

    // A transfer completing in the first reset cycle returns the data shown
    // and writes nothing. A CMD write still waiting there is dropped.
    task automatic apb_reset_cut();
      nwl_apb_req req;
      bit [31:0] entry;
      bit [31:0] value;

      // Register write and read
      apb_cut(apb_req(1, REG_IRQ_ENABLE, 32'h7F), 1, "IRQ_ENABLE write", 1, 0);
      expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a write in the first reset cycle");
      write_reg(REG_IRQ_ENABLE, 32'h55);
      req = apb_req(0, REG_IRQ_ENABLE, 0);
      apb_cut(req, 1, "IRQ_ENABLE read", 1, 0);
      if (req.slverr || req.rdata != 32'h55)
        nwl_log::error($sformatf("IRQ_ENABLE read in the first reset cycle: %08h, PSLVERR %b",
                                 req.rdata, req.slverr));

      // Port entry 2 of bank 1, the shadow bank after reset, whose contents
      // reset leaves alone
      write_reg(REG_CMD, 32'h0000_0206);
      read_reg(REG_DATA0, entry);
      write_reg(REG_DATA0, ~entry);
      apb_cut(apb_req(1, REG_CMD, 32'h0000_020E), 2, "CMD write", 1, 0);
      write_reg(REG_DATA0, ~entry);
      apb_cut(apb_req(1, REG_CMD, 32'h0000_020E), 1, "CMD write", 0, 1);
      write_reg(REG_CMD, 32'h0000_0206);
      read_reg(REG_DATA0, value);
      if (value != entry)
        nwl_log::error($sformatf("port entry %08h after CMD writes cut by reset, expected %08h",
                                 value, entry));
    endtask

    // =========================================================================
    // APB transfers set up in reset
    // =========================================================================
    // Every transfer set up in a reset cycle completes in the next cycle with
    // no wait state, PSLVERR and no effect, whether that cycle is in reset or
    // the first after it. Only a CMD write or a check start set up in the last
    // reset cycle sets TBL_ERR (Interface Specification, sections 2.2 and 7).
    task automatic test_apb_reset_setup();
      bit [31:0] entry;
      bit [31:0] value;
      nwl_apb_req req;
      env.cycle_limit = 200_000;

      // Port entry for the CMD writes set up in reset, all its bits set, so
      // that a write from the staging registers as reset leaves them would show
      write_reg(REG_DATA0, 32'hFFFF_FFFF);
      write_reg(REG_CMD, RESET_PORT_CMD | CMD_WRITE);
      write_reg(REG_CMD, RESET_PORT_CMD);
      read_reg(REG_DATA0, entry);
      if (entry == 0) nwl_log::error("port entry 5 of bank 1 reads zero after a write of all ones");

      for (int op = 0; op < RESET_SETUP_OPS; op++) begin
        for (int length = RESET_LEN_MIN; length <= RESET_LEN_MAX; length++) begin
          for (int position = 0; position < length; position++)
            reset_setup_case(op, length, position, entry);
        end
      end

      // STATUS read set up in the first cycle after reset, where
      // o_commit_done is still low
      env.reset_window(env.cycle + 2, 3);
      while (env.cycle < env.reset_from) env.wait_cycles(1);
      req = apb_req(0, REG_STATUS, 0);
      apb.access(req);
      if (req.setup_cycle != env.reset_until)
        nwl_log::error($sformatf("STATUS read set up in cycle %0d, not in the first after reset (%0d)",
                                 req.setup_cycle, env.reset_until));
      $display("STATUS set up in the first cycle after reset reads %08h", req.rdata);
      if (req.slverr || req.rdata != 0)
        nwl_log::error($sformatf("STATUS set up in the first cycle after reset: %08h, PSLVERR %b",
                                 req.rdata, req.slverr));
      expect_reg(REG_STATUS, STATUS_DONE, "STATUS once o_commit_done is high after reset");

      ucode_reset_cut();

      // The block parses as usual after all these resets
      start_program();
      profile(64, 600);
      traffic(500);
      drain();
      end_checks();
    endtask

    // Transfer op of test_apb_reset_setup
    function nwl_apb_req reset_setup_req(int op, output string what);
      case (op)
        0: begin
          what = "CTRL write";
          return apb_req(1, REG_CTRL, 32'h1);
        end
        1: begin
          what = "IRQ_ENABLE write";
          return apb_req(1, REG_IRQ_ENABLE, 32'hFFFF_FFFF);
        end
        2: begin
          what = "COMMIT_CTRL write arming COMMIT";
          return apb_req(1, REG_COMMIT_CTRL, 32'(CACT_COMMIT));
        end
        3: begin
          what = "COMMIT_CTRL STROBE write";
          return apb_req(1, REG_COMMIT_CTRL, COMMIT_STROBE);
        end
        4: begin
          what = "ID read";
          return apb_req(0, REG_ID, 0);
        end
        5: begin
          what = "CNT_STARTS read";
          return apb_req(0, REG_CNT_STARTS, 0);
        end
        RESET_SETUP_OP_CMD: begin
          what = "CMD write of port entry 5, bank 1";
          return apb_req(1, REG_CMD, RESET_PORT_CMD | CMD_WRITE);
        end
        default: begin
          what = "check start";
          return apb_req(1, REG_CHECK_CTRL, CHECK_START);
        end
      endcase
    endfunction

    // Transfer op set up in reset cycle position (0 for the first) of a reset
    // of length cycles, then every register it can touch at its reset value
    task automatic reset_setup_case(int op, int length, int position, bit [31:0] entry);
      nwl_apb_req req;
      string      what;
      string      where;
      longint     from = env.cycle + 2;
      bit         last = (position == length - 1);
      bit [31:0]  irq = 0;
      bit [31:0]  value;

      req = reset_setup_req(op, what);
      where = last ? $sformatf("the last cycle of a %0d-cycle reset", length) :
          $sformatf("cycle %0d of a %0d-cycle reset", position + 1, length);
      what = {what, " set up in ", where};
      env.reset_window(from, length);
      apb.access_in_reset(req, from + position);
      if (req.aborted || req.setup_cycle != from + position)
        nwl_log::error($sformatf("%s: not presented or dropped (setup phase in cycle %0d)", what,
                                 req.setup_cycle));
      else if (req.waits != 0 || !req.slverr || req.in_reset == last)
        nwl_log::error($sformatf(
                       "%s: %0d wait states, PSLVERR %b, completed %0s, expected no wait state and PSLVERR in %0s",
                       what, req.waits, req.slverr,
                       req.in_reset ? "in reset" : "after reset",
                       last ? "the first cycle after reset" : "reset"));

      // o_commit_done high again, so STATUS reads its reset value
      while (env.cycle < env.reset_until + 2) env.wait_cycles(1);
      if (last && op inside {RESET_SETUP_OP_CMD, RESET_SETUP_OP_CHECK}) irq = IRQ_TBL_ERR;
      expect_reg(REG_IRQ_STATUS, irq, {"IRQ_STATUS after a ", what});
      expect_reg(REG_ID, ID_VALUE, {"ID after a ", what});
      expect_reg(REG_CTRL, 0, {"CTRL after a ", what});
      expect_reg(REG_STATUS, STATUS_DONE, {"STATUS after a ", what});
      expect_reg(REG_IRQ_ENABLE, 0, {"IRQ_ENABLE after a ", what});
      expect_reg(REG_COMMIT_CTRL, 0, {"COMMIT_CTRL after a ", what});
      expect_reg(REG_COMMIT_STATUS, 0, {"COMMIT_STATUS after a ", what});
      expect_reg(REG_EPOCH, 0, {"EPOCH after a ", what});
      expect_reg(REG_BANK_STATUS, BANK_STATUS_RESET, {"BANK_STATUS after a ", what});
      expect_reg(REG_CMD, 0, {"CMD after a ", what});
      expect_reg(REG_CHECK_STATUS, 0, {"CHECK_STATUS after a ", what});
      expect_reg(REG_CHECK_CRC, 0, {"CHECK_CRC after a ", what});
      expect_reg(REG_CNT_STARTS, 0, {"CNT_STARTS after a ", what});
      expect_reg(REG_CNT_COMMIT, 0, {"CNT_COMMIT after a ", what});
      expect_reg(REG_CNT_REFUSED, 0, {"CNT_REFUSED after a ", what});
      if (op == RESET_SETUP_OP_CMD) begin
        write_reg(REG_CMD, RESET_PORT_CMD);
        read_reg(REG_DATA0, value);
        if (value != entry)
          nwl_log::error($sformatf("port entry 5 of bank 1 reads %08h after a %s, written %08h",
                                   value, what, entry));
      end
    endtask

    // Microcode CMD writes of bank 1 whose access phase completes in the first
    // reset cycle: reset wins at that edge and the word keeps its value
    task automatic ucode_reset_cut();
      nwl_apb_req  req;
      bit   [31:0] command;
      bit   [31:0] known   [TBL_DATA_WORDS];
      bit   [31:0] value   [TBL_DATA_WORDS];
      bit          same;
      bit          other;
      int          waits;
      foreach (RESET_UCODE_WORDS[i]) begin
        command = {19'h0, RESET_UCODE_WORDS[i][8:4], RESET_UCODE_WORDS[i][3:0], 4'h0} | CMD_BANK;

        // Known word, read back as written, and the wait states of its write
        for (int w = 0; w < TBL_DATA_WORDS; w++) begin
          value[w] = 32'(env.rng.next());
          write_reg(REG_DATA0 + 12'(4 * w), value[w]);
        end
        req = apb_req(1, REG_CMD, command | CMD_WRITE);
        apb.access(req);
        if (req.slverr) nwl_log::error($sformatf("microcode CMD write %08h rejected", req.wdata));
        waits = req.waits;
        write_reg(REG_CMD, command);
        for (int w = 0; w < TBL_DATA_WORDS; w++) begin
          read_reg(REG_DATA0 + 12'(4 * w), known[w]);
          if (known[w] != value[w])
            nwl_log::error($sformatf("microcode word %03h of bank 1 DATA%0d reads %08h, written %08h",
                                     RESET_UCODE_WORDS[i], w, known[w], value[w]));
        end

        // Its complement, by a CMD write that completes in the first reset cycle
        for (int w = 0; w < TBL_DATA_WORDS; w++) write_reg(REG_DATA0 + 12'(4 * w), ~known[w]);
        apb_cut(apb_req(1, REG_CMD, command | CMD_WRITE), waits + 1,
                $sformatf("microcode CMD write %08h after %0d wait states", command | CMD_WRITE,
                          waits), 1, 0);
        while (env.cycle < env.reset_until + 2) env.wait_cycles(1);
        write_reg(REG_CMD, command);
        same  = 1;
        other = 1;
        for (int w = 0; w < TBL_DATA_WORDS; w++) begin
          read_reg(REG_DATA0 + 12'(4 * w), value[w]);
          same &= (value[w] == known[w]);
          other &= (value[w] == ~known[w]);
        end
        $display(
            "microcode word %03h of bank 1 after a CMD write completing in the first reset cycle (wait states %0d): %0s",
            RESET_UCODE_WORDS[i], waits, same ? "unchanged" : other ? "written" : "changed in part");
        if (!same)
          nwl_log::error($sformatf(
                         "microcode word %03h of bank 1 %0s by a CMD write that completed in the first reset cycle",
                         RESET_UCODE_WORDS[i], other ? "written" : "changed in part"));
      end
    endtask

    // Step table CMD read set up in the first cycle after reset
    // =========================================================================
    function bit [31:0] shadow_cmd(int table_id, int step, int index);
      return 32'(table_id) | CMD_BANK | (32'(step) << 4) | (32'(index) << 8);
    endfunction

    // Distinct entries of one step table, among them the lowest and the
    // highest index, one at step 0 and the other at step 11
    function void pick_entries(int table_id, output bit [31:0] commands[$]);
      int depth = (table_id == 0) ? UC_DEPTH : TC_ENTRIES;
      bit taken[bit [31:0]];
      bit [31:0] command;
      commands.delete();
      commands.push_back(shadow_cmd(table_id, 0, (table_id == 0) ? 0 : depth - 1));
      commands.push_back(shadow_cmd(table_id, STEP_COUNT - 1, (table_id == 0) ? depth - 1 : 0));
      foreach (commands[i]) taken[commands[i]] = 1;
      while (commands.size() < RESET_READ_ENTRIES) begin
        command = shadow_cmd(table_id, int'(env.rng.below(STEP_COUNT)), int'(env.rng.below(depth)));
        if (!taken.exists(command)) begin
          taken[command] = 1;
          commands.push_back(command);
        end
      end
    endfunction

    function bit [TBL_DATA_BITS-1:0] entry_bits(bit [31:0] command);
      bit [TBL_DATA_BITS-1:0] mask = '0;
      int bits = (command[1:0] == 2'd0) ? UC_ENTRY_BITS : TC_ENTRY_BITS;
      for (int b = 0; b < bits; b++) mask[b] = 1'b1;
      return mask;
    endfunction

    // Random words written, the unused bits of a transition entry included,
    // and the entry as a read must return it. Bit 0 is the valid bit in both
    // tables and is always set, so a cleared entry cannot pass for a kept one.
    task automatic write_known(bit [31:0] command, output bit [TBL_DATA_BITS-1:0] expected);
      bit [TBL_DATA_BITS-1:0] words;
      for (int w = 0; w < TBL_DATA_WORDS; w++) words[w*32+:32] = 32'(env.rng.next());
      words[0] = 1'b1;
      for (int w = 0; w < entry_words(command); w++)
        write_reg(REG_DATA0 + 12'(4 * w), words[w*32+:32]);
      write_reg(REG_CMD, command | CMD_WRITE);
      expected = words & entry_bits(command);
    endtask

    task automatic expect_data(bit [TBL_DATA_BITS-1:0] expected, int count, string what);
      bit [31:0] value;
      for (int w = 0; w < count; w++) begin
        read_reg(REG_DATA0 + 12'(4 * w), value);
        if (value != expected[w*32+:32])
          nwl_log::error($sformatf(
                         "%s: DATA%0d reads %08h, expected %08h", what, w, value, expected[w*32+:32]
                         ));
      end
    endtask

    // CMD read away from reset, as a reference for the rounds
    task automatic cmd_read(bit [31:0] command, bit [TBL_DATA_BITS-1:0] expected);
      nwl_apb_req req = apb_req(1, REG_CMD, command);
      string      what = $sformatf("CMD read %04h", command & CMD_KEY_MASK);
      apb.access(req);
      if (req.slverr) nwl_log::error($sformatf("%s: PSLVERR", what));
      expect_equal({what, ": wait states"}, req.waits, STEP_READ_WAITS);
      expect_data(expected, entry_words(command), what);
    endtask

    // Reset of the given length entered from an idle bus, then the CMD read
    // with its setup phase in the first cycle with i_rst_n high
    task automatic reset_cmd_read(bit [31:0] command, int length, bit [TBL_DATA_BITS-1:0] expected);
      nwl_apb_req req = apb_req(1, REG_CMD, command);
      string      what;
      longint     first_high;
      what = $sformatf("CMD read %04h after a %0d-cycle reset", command & CMD_KEY_MASK, length);

      env.reset_window(env.cycle + env.rng.range(1, 4), length);
      first_high = env.reset_until;
      while (env.cycle < first_high - 1) begin
        env.wait_cycles(1);
        if (!env.vif.rst_n && env.vif.psel)
          nwl_log::error($sformatf("%s: i_psel high in reset cycle %0d", what, env.cycle));
      end

      // Queued in the last reset cycle after the driver has stepped, so its
      // setup phase is driven in the next cycle
      apb.queue.push_back(req);
      while (!req.done) begin
        env.wait_cycles(1);
        if (env.cycle == first_high) begin
          if (!env.vif.rst_n || !env.vif.psel || env.vif.penable)
            nwl_log::error($sformatf("%s: no setup phase in the first cycle after reset", what));
          if (env.vif.pready)
            nwl_log::error($sformatf("%s: o_pready high in the first cycle after reset", what));
        end
      end
      expect_equal({what, ": setup phase cycle"}, req.setup_cycle, first_high);
      expect_equal({what, ": wait states"}, req.waits, STEP_READ_WAITS);
      expect_equal({what, ": completion cycle"}, env.cycle, first_high + 1 + STEP_READ_WAITS);
      if (req.slverr || req.in_reset || req.aborted)
        nwl_log::error($sformatf(
                       "%s: PSLVERR %b, completed in reset %b, dropped %b",
                       what,
                       req.slverr,
                       req.in_reset,
                       req.aborted
                       ));

      // Reset cleared DATA, so every register shows what the read left
      expect_reg(REG_CMD, command & CMD_MASK, {what, ": CMD"});
      expect_data(expected, TBL_DATA_WORDS, what);
      expect_reg(REG_BANK_STATUS, BANK_STATUS_RESET, {what, ": BANK_STATUS"});
      expect_reg(REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS"});
    endtask

    task automatic test_apb_reset_cmd_read();
      bit [             31:0] ucode      [$];
      bit [             31:0] transitions[$];
      bit [             31:0] command;
      bit [TBL_DATA_BITS-1:0] expected;
      bit [TBL_DATA_BITS-1:0] entries    [int unsigned];
      int                     reads      [2] = '{0, 0};
      int                     table_id;
      env.cycle_limit = 40_000;

      // Bank 1 is the shadow bank from reset on, as no strobe is made
      pick_entries(0, ucode);
      pick_entries(1, transitions);
      foreach (ucode[i]) begin
        write_known(ucode[i], expected);
        entries[ucode[i]] = expected;
      end
      foreach (transitions[i]) begin
        write_known(transitions[i], expected);
        entries[transitions[i]] = expected;
      end
      foreach (entries[key]) cmd_read(key, entries[key]);

      // Every reset length with both tables. Reset clears the valid bit of
      // every transition entry and keeps the rest of the tables.
      for (int round = 0; round < RESET_READ_ROUNDS; round++) begin
        table_id = (round / RESET_LENGTH_MAX) % 2;
        if (table_id == 0) command = ucode[reads[0]%ucode.size()];
        else command = transitions[reads[1]%transitions.size()];
        reads[table_id]++;
        expected = entries[command];
        if (table_id == 1) expected[0] = 1'b0;
        reset_cmd_read(command, 1 + round % RESET_LENGTH_MAX, expected);
      end
      end_checks();
    endtask

    // =========================================================================
    // PARSE_EN changes under traffic
    // =========================================================================
    task automatic test_parse_toggle();
      bit [31:0] status;
      bit [31:0] crc;
      bit [31:0] value;
      bit        slverr;
      bit [ 3:0] strb;
      int        bank;
      env.cycle_limit = 200_000;
      start_program();
      wait_done();
      load_bank(program_path, int'(env.cref.shadow()));
      sb.latency_check = 1;
      profile(64, 64);
      seg.pending = 1_000_000;
      for (int i = 0; i < 16; i++) begin
        env.wait_cycles(env.rng.range(50, 400));
        strb = env.rng.percent(70) ? 4'hF : (env.rng.percent(50) ? 4'h1 : 4'hE);
        write_reg(REG_CTRL, {31'h0, !apb.parse_en}, strb);

        // PARSE_EN locks no bank: the shadow bank is read and written under
        // traffic, the active bank is refused
        if (i == 5 || i == 10) begin
          bank = int'(env.cref.shadow());
          apb.write(REG_CMD, 32'h0000_0202 | (bank[0] ? CMD_BANK : 0), slverr);
          if (slverr)
            nwl_log::error($sformatf("port read of shadow bank %0d refused with PARSE_EN %0d",
                                     bank, apb.parse_en));
          read_reg(REG_DATA0, value);
          if (value != bank_image[bank][32'h0202][31:0])
            nwl_log::error($sformatf("port entry 2 of bank %0d reads %08h, written %08h", bank,
                                     value, bank_image[bank][32'h0202][31:0]));
          write_entry(bank, 32'h0202, bank_image[bank][32'h0202]);
          expect_bank_status("after a write of the shadow bank");
          apb.write(REG_CMD, 32'h0000_0202 | (bank[0] ? 0 : CMD_BANK), slverr);
          if (!slverr)
            nwl_log::error($sformatf("port read of active bank %0d accepted", 1 - bank));
        end
      end
      if (!apb.parse_en) write_reg(REG_CTRL, 32'h1);

      // Commit under traffic, then the old bank is refused while its packets
      // drain and accepted once o_commit_done is high
      env.wait_cycles(20);
      bank = int'(env.cref.shadow());
      run_check(status, crc);
      arm(CACT_COMMIT, crc);
      strobe_local();
      apb.write(REG_CMD, 32'h0000_0202 | (bank[0] ? 0 : CMD_BANK), slverr);
      if (!slverr) nwl_log::error("CMD read of the old bank accepted right after a commit");
      read_reg(REG_INFLIGHT, value);
      if (value[(1-bank)*16+:INFLIGHT_BITS] == 0)
        nwl_log::note($sformatf("INFLIGHT %08h, no packet of the old bank in flight", value));
      expect_commit(1, REASON_NONE);
      wait_done();
      apb.write(REG_CMD, 32'h0000_0202 | (bank[0] ? 0 : CMD_BANK), slverr);
      if (slverr) nwl_log::error("CMD read of the old bank refused after the drain");

      seg.pending = 0;
      drain();
      ucode_readback(1 - bank, 40);
      write_reg(REG_CTRL, 32'h1);
      end_checks();
    endtask

    // BANK_STATUS as the commit reference holds it
    task automatic expect_bank_status(string what);
      bit [31:0] value;
      read_reg(REG_BANK_STATUS, value);
      if (value[0] != env.cref.active() || value[4:3] != {env.cref.committed[1], env.cref.committed[0]})
        nwl_log::error($sformatf("BANK_STATUS %08h %s, active bank %0d, committed %0d%0d", value,
                                 what, env.cref.active(), env.cref.committed[1],
                                 env.cref.committed[0]));
    endtask

    // Microcode words of the shadow bank read back over APB against the
    // entries as written
    task automatic ucode_readback(int bank, int count);
      int unsigned key;
      bit          slverr;
      bit [31:0]   value;
      for (int i = 0; i < count; i++) begin
        key = (env.rng.below(UC_DEPTH) << 8) | (env.rng.below(STEP_COUNT) << 4);
        if (!bank_image[bank].exists(key)) begin
          nwl_log::error($sformatf("microcode entry %04h of bank %0d was never written", key, bank));
          return;
        end
        apb.write(REG_CMD, key | (bank[0] ? CMD_BANK : 0), slverr);
        if (slverr) nwl_log::error($sformatf("microcode read %04h of bank %0d refused", key, bank));
        for (int word = 0; word < TBL_DATA_WORDS; word++) begin
          read_reg(REG_DATA0 + 12'(4 * word), value);
          if (value != bank_image[bank][key][word*32+:32])
            nwl_log::error($sformatf("microcode entry %04h of bank %0d DATA%0d read %08h, written %08h",
                                     key, bank, word, value, bank_image[bank][key][word*32+:32]));
        end
      end
    endtask

    // =========================================================================
    // Registers, interrupts, check and commit strobe
    // =========================================================================
    task automatic test_regs();
      // Reset values of REG_READ_ONLY, the counters reset to zero
      bit [31:0] reset_value[10] = '{
          ID_VALUE,
          VERSION_VALUE,
          STATUS_DONE,
          0,
          0,
          0,
          0,
          BANK_STATUS_RESET,
          0,
          0
      };
      bit [11:0] read_only[$];
      bit [31:0] value;
      bit [31:0] status;
      bit [31:0] crc;
      bit slverr;
      bit [31:0] entry;
      env.cycle_limit = 200_000;
      foreach (REG_READ_ONLY[i]) read_only.push_back(REG_READ_ONLY[i]);
      for (int i = 0; i < COUNTER_COUNT; i++) read_only.push_back(counter_reg(i));

      // Reset values
      foreach (read_only[i])
        expect_reg(read_only[i], (i < $size(reset_value)) ? reset_value[i] : 0,
                   $sformatf("register %03h after reset", read_only[i]));
      expect_reg(REG_CTRL, 0, "CTRL after reset");
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
      expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
      expect_reg(REG_CMD, 0, "CMD after reset");
      expect_reg(REG_COMMIT_CRC, 0, "COMMIT_CRC after reset");
      expect_reg(REG_COMMIT_CTRL, 0, "COMMIT_CTRL after reset");
      expect_reg(REG_CHECK_CTRL, 0, "CHECK_CTRL after reset");
      expect_reg(REG_ECC_LOG, 0, "ECC_LOG after reset");
      for (int i = 0; i < TBL_DATA_WORDS; i++)
        expect_reg(REG_DATA0 + 12'(4 * i), 0, $sformatf("DATA%0d after reset", i));

      // Low address bits ignored
      expect_reg(REG_ID | 12'h3, ID_VALUE, "ID at byte offset 3");

      // Read-only registers ignore writes
      foreach (read_only[i]) begin
        apb.write(read_only[i], 32'(env.rng.next()), slverr);
        if (slverr)
          nwl_log::error($sformatf("write to read-only %03h answered with PSLVERR", read_only[i]));
      end
      expect_reg(REG_ID, ID_VALUE, "ID after write");
      expect_reg(REG_VERSION, VERSION_VALUE, "VERSION after write");
      expect_reg(REG_STATUS, STATUS_DONE, "STATUS after write");
      expect_reg(REG_BANK_STATUS, BANK_STATUS_RESET, "BANK_STATUS after write");
      expect_reg(REG_CHECK_STATUS, 0, "CHECK_STATUS after write");
      expect_reg(REG_CNT_STARTS, 0, "CNT_STARTS after write");
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after read-only writes");

      // ECC_LOG clears on bit 0 only and holds nothing after reset
      write_reg(REG_ECC_LOG, 32'hFFFF_FFFF);
      expect_reg(REG_ECC_LOG, 0, "ECC_LOG after a clearing write");

      // Byte strobes on read-write registers
      write_reg(REG_DATA0 + 12'h4, 32'hFFFF_FFFF);
      write_reg(REG_DATA0 + 12'h4, 32'h1234_5678, 4'b0101);
      expect_reg(REG_DATA0 + 12'h4, 32'hFF34_FF78, "DATA1 after strobed write");
      write_reg(REG_DATA0 + 12'h4, 32'h0000_0000, 4'b0000);
      expect_reg(REG_DATA0 + 12'h4, 32'hFF34_FF78, "DATA1 after write without strobes");
      write_reg(REG_COMMIT_CRC, 32'hFFFF_FFFF);
      write_reg(REG_COMMIT_CRC, 32'h1234_5678, 4'b0101);
      expect_reg(REG_COMMIT_CRC, 32'hFF34_FF78, "COMMIT_CRC after strobed write");
      write_reg(REG_COMMIT_CRC, 0);
      write_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
      expect_reg(REG_IRQ_ENABLE, IRQ_ALL, "IRQ_ENABLE reserved bits");
      write_reg(REG_IRQ_ENABLE, 32'h0000_0000, 4'b1110);
      expect_reg(REG_IRQ_ENABLE, IRQ_ALL & 32'hFF, "IRQ_ENABLE after write without byte 0");
      if (env.vif.irq) nwl_log::error("o_irq high with IRQ_STATUS clear");
      write_reg(REG_IRQ_ENABLE, 0);
      write_reg(REG_CTRL, 32'hFFFF_FFFE);
      expect_reg(REG_CTRL, 0, "CTRL reserved bits");

      // Armed action, reserved bits and byte strobes
      write_reg(REG_COMMIT_CTRL, CACT_COMMIT);
      expect_reg(REG_COMMIT_CTRL, CACT_COMMIT, "COMMIT_CTRL armed for COMMIT");
      write_reg(REG_COMMIT_CTRL, 32'hFFFF_FEFF);
      expect_reg(REG_COMMIT_CTRL, 32'h3, "COMMIT_CTRL reserved bits");
      write_reg(REG_COMMIT_CTRL, CACT_REVERT, 4'b1110);
      expect_reg(REG_COMMIT_CTRL, 32'h3, "COMMIT_CTRL after a write without byte 0");
      write_reg(REG_COMMIT_CTRL, 0);
      write_reg(REG_CHECK_CTRL, 32'hFFFF_FFFE);
      expect_reg(REG_CHECK_CTRL, 0, "CHECK_CTRL after a write without START");
      expect_reg(REG_CHECK_STATUS, 0, "CHECK_STATUS after a write without START");

      // Unmapped addresses
      foreach (REG_UNMAPPED[i]) begin
        apb.read(REG_UNMAPPED[i], value, slverr);
        if (!slverr || value != 0)
          nwl_log::error(
              $sformatf("read of unmapped %03h: data %08h PSLVERR %b", REG_UNMAPPED[i], value,
                        slverr));
        apb.write(REG_UNMAPPED[i], 32'hFFFF_FFFF, slverr);
        if (!slverr)
          nwl_log::error($sformatf("write to unmapped %03h without PSLVERR", REG_UNMAPPED[i]));
      end
      expect_reg(REG_IRQ_STATUS, IRQ_ADDR_ERR, "IRQ_STATUS after unmapped accesses");
      expect_reg(REG_CTRL, 0, "CTRL after unmapped writes");

      // Interrupt line and write-one-to-clear
      if (env.vif.irq) nwl_log::error("o_irq high with no enable");
      write_reg(REG_IRQ_ENABLE, IRQ_ADDR_ERR);
      env.wait_cycles(2);
      if (!env.vif.irq) nwl_log::error("o_irq low with ADDR_ERR set and enabled");
      write_reg(REG_IRQ_STATUS, ~IRQ_ADDR_ERR);
      expect_reg(REG_IRQ_STATUS, IRQ_ADDR_ERR, "IRQ_STATUS after clearing other bits");
      write_reg(REG_IRQ_STATUS, IRQ_ADDR_ERR);
      env.wait_cycles(2);
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing ADDR_ERR");
      if (env.vif.irq) nwl_log::error("o_irq high after ADDR_ERR was cleared");
      write_reg(REG_IRQ_ENABLE, 0);

      // Table commands refused by field range, on the shadow bank
      check_cmd_refused(32'h0000_000F, "TABLE 3");
      check_cmd_refused(32'h0000_00CC, "microcode STEP 12");
      check_cmd_refused(32'h0000_100C, "microcode INDEX 16");
      check_cmd_refused(32'h0000_00CD, "transition STEP 12");
      check_cmd_refused(32'h0000_080E, "port INDEX 8");

      // The active bank is refused, bank 0 after reset
      check_cmd_refused(32'h0000_030A, "port write to the active bank");
      check_cmd_refused(32'h0000_0302, "port read of the active bank");

      // Port entry write and read back on the shadow bank
      entry = 32'(env.rng.next());
      write_reg(REG_DATA0, entry);
      write_reg(REG_DATA0 + 12'h4, 32'hA5A5_A5A5);
      write_reg(REG_CMD, 32'h0000_030E);
      write_reg(REG_DATA0, 32'hFFFF_FFFF);
      write_reg(REG_CMD, 32'h0000_0306);
      expect_reg(REG_DATA0, entry & 32'h1FFF, "port entry read back");
      expect_reg(REG_DATA0 + 12'h4, 32'hA5A5_A5A5, "DATA1 after port entry read");
      expect_reg(REG_CMD, 32'h0000_0306, "CMD read back");
      write_reg(REG_CMD, 32'hFFFF_E306);
      expect_reg(REG_CMD, 32'h0000_0306, "CMD reserved bits");

      // Transition entry write and read back
      for (int i = 0; i < 3; i++) write_reg(REG_DATA0 + 12'(4 * i), 32'hFFFF_FFFF);
      write_reg(REG_CMD, 32'h0000_1FBD);
      for (int i = 0; i < 3; i++) write_reg(REG_DATA0 + 12'(4 * i), 0);
      write_reg(REG_CMD, 32'h0000_1FB5);
      expect_reg(REG_DATA0, 32'hFFFF_FFFF, "transition entry word 0");
      expect_reg(REG_DATA0 + 12'h4, 32'hFFFF_FFFF, "transition entry word 1");
      expect_reg(REG_DATA0 + 12'h8, 32'h007F_FFFF, "transition entry word 2");

      // Strobe with nothing armed, also when it meets a clearing write
      apb.commit_pulse = 1;
      env.wait_cycles(3);
      expect_commit(0, REASON_NOT_ARMED);
      expect_reg(REG_COMMIT_STATUS, 32'h11, "COMMIT_STATUS after a strobe with nothing armed");
      expect_reg(REG_IRQ_STATUS, IRQ_COMMIT_REFUSED, "IRQ_STATUS after a strobe");
      expect_reg(REG_EPOCH, 0, "EPOCH after a strobe");
      expect_reg(REG_COMMIT_SEQ, 0, "COMMIT_SEQ after a strobe");
      apb.write(REG_IRQ_STATUS, IRQ_COMMIT_REFUSED, slverr, 4'hF, 1);
      expect_reg(REG_IRQ_STATUS, IRQ_COMMIT_REFUSED,
                 "COMMIT_REFUSED cleared in the cycle of a strobe");
      write_reg(REG_IRQ_STATUS, IRQ_ALL);

      // Refusals in the order of the reason table
      write_reg(REG_COMMIT_CTRL, 32'h3);
      strobe_local();
      expect_reg(REG_COMMIT_STATUS, 32'h11, "COMMIT_STATUS after a strobe with ACTION 3");
      arm(CACT_COMMIT, 0);
      strobe_pin(2);
      expect_reg(REG_COMMIT_STATUS, 32'h25, "COMMIT_STATUS after COMMIT of an unchecked bank");
      expect_reg(REG_COMMIT_CTRL, 0, "COMMIT_CTRL after a strobe");
      arm(CACT_REVERT, 0);
      strobe_local();
      expect_reg(REG_COMMIT_STATUS, 32'h79, "COMMIT_STATUS after REVERT with no committed image");

      // Strobe in the first access cycle of an arming write: judged on the
      // action armed before, then the write arms
      apb.write(REG_COMMIT_CTRL, CACT_COMMIT, slverr, 4'hF, 1);
      expect_reg(REG_COMMIT_STATUS, 32'h11, "COMMIT_STATUS after a strobe meeting an arming write");
      expect_reg(REG_COMMIT_CTRL, CACT_COMMIT, "COMMIT_CTRL armed in the cycle of a strobe");
      write_reg(REG_COMMIT_CTRL, 0);

      // Check of the whole program in the shadow bank: CMD writes and a
      // COMMIT strobe are refused while it runs
      load_bank(program_path, 1);
      write_reg(REG_CHECK_CTRL, CHECK_START);
      expect_reg(REG_STATUS, STATUS_DONE | STATUS_CHECK_BUSY, "STATUS while a check runs");
      check_cmd_refused(32'h0000_0306, "port read during a check");
      apb.write(REG_CHECK_CTRL, CHECK_START, slverr);
      if (!slverr) nwl_log::error("check start accepted while a check runs");
      write_reg(REG_IRQ_STATUS, IRQ_TBL_ERR);
      arm(CACT_COMMIT, nwl_model_crc(1));
      strobe_local();
      expect_reg(REG_COMMIT_STATUS, 32'h65, "COMMIT_STATUS after a strobe during a check");
      while (env.cref.check_busy) env.wait_cycles(1);
      expect_reg(REG_CHECK_STATUS, 32'h0000_000E, "CHECK_STATUS after the check");
      expect_reg(REG_CHECK_CRC, nwl_model_crc(1), "CHECK_CRC after the check");
      expect_reg(REG_BANK_STATUS, 32'h42, "BANK_STATUS after the check of bank 1");
      arm(CACT_COMMIT, ~nwl_model_crc(1));
      strobe_pin(1);
      expect_reg(REG_COMMIT_STATUS, 32'h45, "COMMIT_STATUS after COMMIT with a wrong CRC");

      // Accepted COMMIT: bank 1 active, bank 0 refused while it drains
      arm(CACT_COMMIT, nwl_model_crc(1));
      strobe_local();
      check_cmd_refused(32'h0000_0302, "port read of the old bank while it drains");
      expect_reg(REG_COMMIT_STATUS, 32'h07, "COMMIT_STATUS after an accepted COMMIT");
      expect_reg(REG_CNT_COMMIT, 1, "CNT_COMMIT after an accepted COMMIT");
      expect_reg(REG_CNT_REFUSED, 32'(env.cref.cnt_refused), "CNT_REFUSED after the refusals");
      expect_reg(REG_EPOCH, 32'h101, "EPOCH after an accepted COMMIT");
      expect_reg(REG_COMMIT_SEQ, rx.next_seq, "COMMIT_SEQ after an accepted COMMIT");
      wait_done();
      expect_reg(REG_BANK_STATUS, 32'h55, "BANK_STATUS after the drain");
      check_cmd_refused(32'h0000_0306, "port read of the new active bank");
      write_reg(REG_CMD, 32'h0000_0302);
      read_reg(REG_IRQ_STATUS, value);
      if ((value & (IRQ_DRAIN_DONE | IRQ_CHECK_DONE)) != (IRQ_DRAIN_DONE | IRQ_CHECK_DONE))
        nwl_log::error($sformatf("IRQ_STATUS %08h after a check and a drain", value));
      write_reg(REG_IRQ_ENABLE, IRQ_CHECK_DONE);
      env.wait_cycles(2);
      if (!env.vif.irq) nwl_log::error("o_irq low with CHECK_DONE set and enabled");
      write_reg(REG_IRQ_ENABLE, 0);

      // Bank 0 holds no committed image
      arm(CACT_REVERT, 0);
      strobe_local();
      expect_commit(0, REASON_NO_REVERT);
      write_reg(REG_IRQ_STATUS, IRQ_ALL);

      enable();
      profile(64, 256);
      traffic(500);
      drain();
      end_checks();
    endtask

    task automatic check_cmd_refused(bit [31:0] command, string what);
      bit slverr;
      bit [31:0] value;
      write_reg(REG_IRQ_STATUS, IRQ_TBL_ERR);
      apb.write(REG_CMD, command, slverr);
      if (!slverr) nwl_log::error($sformatf("CMD %08h (%s) accepted", command, what));
      read_reg(REG_IRQ_STATUS, value);
      if (!value[0]) nwl_log::error($sformatf("CMD %08h (%s) did not set TBL_ERR", command, what));
      write_reg(REG_IRQ_STATUS, IRQ_TBL_ERR);
    endtask

    // =========================================================================
    // Directed packet case files
    // =========================================================================
    task automatic test_cases();
      string files[$];
      string file;
      int    count;
      env.cycle_limit = 400_000;
      start_program();
      sb.latency_check = 1;
      profile(64, 64);
      seg.line_rate = 0;
      seg.align = 0;

      file = "";
      for (int i = 0; i < case_list.len(); i++) begin
        if (case_list[i] == ",") begin
          if (file != "") files.push_back(file);
          file = "";
        end else begin
          file = {file, string'(case_list[i])};
        end
      end
      if (file != "") files.push_back(file);
      if (files.size() == 0) nwl_log::error("no case files given (+CASES)");

      foreach (files[f]) begin
        if (nwl_case_load(files[f]) != 0) begin
          nwl_log::error($sformatf("case file %s could not be read", files[f]));
          continue;
        end
        count = nwl_case_count();
        if (count <= 0) nwl_log::error($sformatf("case file %s holds no packets", files[f]));
        $display("cases %s: %0d packets", files[f], count);
        for (int i = 0; i < count; i++) send(seg.gen.make_case(i));
        wait_sent();
      end
      drain();
      end_checks();
    endtask

    // Scapy packets, header maps also checked against Scapy's own offsets
    task automatic test_scapy();
      string       pcap_path;
      string       offsets_path;
      int          count;
      int unsigned base;
      env.cycle_limit = 400_000;
      if (!$value$plusargs("PCAP=%s", pcap_path) || !$value$plusargs("OFFSETS=%s", offsets_path))
      begin
        nwl_log::error("no Scapy files given (+PCAP, +OFFSETS)");
        return;
      end
      if (nwl_pcap_load(pcap_path, offsets_path) != 0) begin
        nwl_log::error($sformatf("Scapy files %s could not be read", pcap_path));
        return;
      end
      count = nwl_pcap_count();
      if (count <= 0) nwl_log::error($sformatf("Scapy set %s holds no packets", pcap_path));
      $display("scapy %s: %0d packets", pcap_path, count);
      start_program();
      sb.latency_check = 1;
      profile(64, 64);
      seg.line_rate = 0;
      seg.align = 0;

      // Starts are numbered in send order, so the sequence numbers are known
      wait_sent();
      env.wait_cycles(16);
      base = rx.next_seq;
      for (int i = 0; i < count; i++) begin
        sb.scapy_of_seq[base+i] = i;
        send(seg.gen.make_pcap(i));
      end
      wait_sent();
      drain();
      expect_equal("header maps checked against Scapy", sb.scapy_checked, count);
      $display("METRIC test=%s scapy_csum_verdicts=%0d exc_checksum=%0d", name,
               sb.scapy_csum_checked, sb.exc_count[EXC_CHECKSUM]);
      if (name == "scapy_csum" && sb.scapy_csum_checked < count - count / 10)
        nwl_log::error($sformatf("%0d Scapy checksum verdicts scored, expected nine in ten of %0d",
                                 sb.scapy_csum_checked, count));
      end_checks();
    endtask

    // =========================================================================
    // Random program, random packets
    // =========================================================================
    task automatic test_random_prog();
      int                       count = RAND_PACKETS;
      string                    dump_path = "";
      int                       dump = 0;
      int unsigned              base;
      longint                   depths[DEPTH_MAX+1];
      longint                   deep = 0;
      string                    text;
      nwl_packet                pkt;
      bit        [WIN_BITS-1:0] window;
      int                       win_len;
      int                       depth;
      int                       csum_fix = 0;
      longint                   csum_fixed = 0;
      longint                   csum_kinds[6];

      void'($value$plusargs("PACKETS=%d", count));
      void'($value$plusargs("DUMP=%s", dump_path));
      void'($value$plusargs("CSUM_FIX=%d", csum_fix));
      env.cycle_limit = 200_000 + 8 * count;
      if (nwl_rand_depth_load(program_path) != 0) begin
        nwl_log::error($sformatf("program %s could not be read for the depth count", program_path));
        return;
      end
      if (dump_path != "") begin
        dump = $fopen(dump_path, "w");
        if (dump == 0) nwl_log::error($sformatf("cannot write %s", dump_path));
      end
      start_program();
      sb.latency_check = 1;
      sb.fixed_check = 1;
      sb.depth_by_model = 1;
      profile(RAND_LEN_MIN, RAND_LEN_MAX);
      seg.idle_pct = 5;

      // Starts are numbered in send order, so the sequence numbers are known
      wait_sent();
      env.wait_cycles(16);
      base = rx.next_seq;
      foreach (depths[d]) depths[d] = 0;
      foreach (csum_kinds[k]) csum_kinds[k] = 0;
      for (int i = 0; i < count; i++) begin
        pkt = new(env.rng.range(RAND_LEN_MIN, RAND_LEN_MAX), int'(env.rng.below(PORT_COUNT)));
        foreach (pkt.bytes[b]) pkt.bytes[b] = 8'(env.rng.next());
        window = '0;
        win_len = (pkt.len < WIN_BYTES) ? pkt.len : WIN_BYTES;
        for (int b = 0; b < win_len; b++) window[b*8+:8] = pkt.bytes[b];

        // Half of the packets get a valid checksum at the steps that check one
        if (csum_fix != 0 && env.rng.below(2) == 0) begin
          if (nwl_rand_csum_fix(window, win_len, int'(pkt.len > WIN_BYTES), pkt.port) > 0)
            csum_fixed++;
          for (int b = 0; b < win_len; b++) pkt.bytes[b] = window[b*8+:8];
        end
        depth = nwl_rand_depth(window, win_len, int'(pkt.len > WIN_BYTES), pkt.port);
        if (csum_fix != 0) csum_kinds[nwl_rand_csum_kind()]++;
        if (depth < 0 || depth > DEPTH_MAX) begin
          nwl_log::error($sformatf("no parse depth for packet %0d", i));
        end else begin
          depths[depth]++;
          if (depth >= DEPTH_MAX / 2) deep++;
        end
        if (dump != 0) begin
          text = "";
          foreach (pkt.bytes[b]) text = {text, $sformatf("%02h", pkt.bytes[b])};
          $fdisplay(dump, "# seq %0d", base + i);
          $fdisplay(dump, "%0d %s", pkt.port, text);
        end
        send(pkt);
      end
      wait_sent();
      drain();
      if (dump != 0) $fclose(dump);

      // Exception kinds as delivered, depth from the model
      $display(
          "METRIC test=%s rand_packets=%0d exc_none=%0d exc_no_program=%0d exc_unknown=%0d exc_truncated=%0d exc_window=%0d exc_malformed=%0d exc_no_progress=%0d exc_depth=%0d",
          name, count, sb.exc_count[0], sb.exc_count[2], sb.exc_count[4], sb.exc_count[5],
          sb.exc_count[6], sb.exc_count[7], sb.exc_count[8], sb.exc_count[10]);
      text = "";
      foreach (depths[d]) text = {text, $sformatf(" d%0d=%0d", d, depths[d])};
      $display("METRIC test=%s steps_entered%s six_or_more=%0d", name, text, deep);
      sb.depth_latency_report(name, 1);
      if (csum_fix != 0) begin
        // Last range checked in each parse, by the model
        $display(
            "METRIC test=%s exc_checksum=%0d csum_fixed=%0d odd_pass=%0d odd_fail=%0d even_pass=%0d even_fail=%0d above_64=%0d",
            name, sb.exc_count[EXC_CHECKSUM], csum_fixed, csum_kinds[1], csum_kinds[2],
            csum_kinds[3], csum_kinds[4], csum_kinds[5]);
        if (sb.exc_count[EXC_CHECKSUM] < count / 20 || csum_fixed < count / 20)
          nwl_log::error($sformatf("%0d CHECKSUM results and %0d packets with a checksum made valid, expected %0d of each",
                                   sb.exc_count[EXC_CHECKSUM], csum_fixed, count / 20));
        for (int k = 1; k <= 5; k++)
          if (csum_kinds[k] < count / 100)
            nwl_log::error($sformatf("checksum range kind %0d in %0d packets, expected %0d", k,
                                     csum_kinds[k], count / 100));
      end
      end_checks();
    endtask

    // =========================================================================
    // Traffic contract at its edge
    // =========================================================================
    // Fills beats from the given segment on with as many starts as the
    // contract allows, each beat packed as densely as its first free segment
    // permits. Spare segments go to idle segments and longer frames, and the
    // last frame of a beat may straddle into the next beat. Frames of more
    // than two segments are sent only once the bucket allows fewer than four
    // starts, so that they never cut a burst short. The window of the last
    // frame of the block is at times completed only some beats later.
    // Returns the next free segment.
    task automatic edge_beats(longint first, int beats, int spare_pct, int long_pct, int late_pct,
                              output longint cursor_out);
      longint    cursor = first;
      longint    beat_number = first / SEG_COUNT;
      longint    beat_last;
      longint    positions[$];
      longint    start;
      nwl_packet pkt;
      int        allowed;
      int        fit;
      int        slack;
      int        gap;
      int        extra;
      int        segments;
      int        remaining;

      for (int n = 0; n < beats; n++, beat_number++) begin
        while (beat_number > env.cycle + LOOKAHEAD_BEATS) env.wait_cycles(1);
        beat_last = beat_number * SEG_COUNT + SEG_COUNT - 1;
        if (cursor < beat_number * SEG_COUNT) cursor = beat_number * SEG_COUNT;
        if (cursor > beat_last) continue;
        allowed = MAX_STARTS - seg.starts_at(beat_number);
        if (seg.tokens_at(beat_number) < allowed) allowed = seg.tokens_at(beat_number);
        fit = int'(beat_last - cursor) / 2 + 1;
        if (fit < allowed) allowed = fit;

        for (int i = 0; i < allowed; i++) begin
          remaining = allowed - 1 - i;
          positions.delete();
          gap   = 0;
          extra = 0;
          if (remaining > 0) begin
            slack = int'(beat_last - cursor) - 2 * remaining;
            if (slack > 0 && env.rng.percent(spare_pct)) gap = env.rng.range(0, slack);
            if (slack - gap > 0 && env.rng.percent(spare_pct))
              extra = env.rng.range(0, slack - gap);
            segments = 2 + extra;
          end else begin
            if (beat_last > cursor && env.rng.percent(spare_pct))
              gap = env.rng.range(0, int'(beat_last - cursor));
            segments = (allowed < MAX_STARTS && env.rng.percent(long_pct)) ? env.rng.range(3, 5) : 2;
          end
          start = cursor + gap;
          pkt = packet((segments == 2) ? 64 : env.rng.range(
                       (segments - 1) * SEG_BYTES + 1, segments * SEG_BYTES));
          if (env.rng.percent(1)) pkt.error_segment = int'(env.rng.below(segments));
          positions.push_back(start);
          for (int k = 1; k < segments; k++) positions.push_back(start + k);

          // Late window: the second segment up to WAIT_LIMIT beats on
          if (n == beats - 1 && remaining == 0 && segments == 2 && env.rng.percent(late_pct))
            positions[1] = (beat_number + 1 + env.rng.below(WAIT_LIMIT)) * SEG_COUNT +
                env.rng.below(SEG_COUNT);
          seg.place_at(pkt, positions);
          cursor = positions[positions.size()-1] + 1;
        end
      end
      cursor_out = cursor;
    endtask

    task automatic test_contract_burst();
      longint cursor;
      int     spare_pct;
      int     pause;
      env.cycle_limit = 200_000;
      start_program();
      sb.latency_check = 1;
      sb.depth_by_model = 1;
      profile(64, 64);
      seg.line_rate = 0;
      wait_sent();
      env.wait_cycles(16);
      cursor = (env.cycle + 2) * SEG_COUNT;

      // Result FIFO full while the window FIFO is deep
      if (name == "contract_bp") begin
        sb.latency_check = 0;
        allow_res_drop = 1;
        sb.judge_drops = 1;
        sb.rate_log = 1;
        env.mon.set_stall(50, 600, 20, 300);
      end

      // Every result held to the window FIFO wait that the contract allows
      if (name == "contract_queue_limit") sb.queue_limit = QUEUE_WAIT_LIMIT;

      // PARSE_EN flips at random while the window FIFO is deep, so that many
      // windows wait in it across a change of their stamp
      if (name == "contract_toggle") begin
        toggle_run  = 1;
        toggle_busy = 1;
        fork
          toggle_parse();
        join_none
      end

      // Burst from a full bucket, the sustained edge of two starts a beat,
      // then a pause that refills the bucket fully or in part
      for (int block = 0; block < EDGE_BLOCKS; block++) begin
        case (block % 3)
          0: spare_pct = 0;
          1: spare_pct = 30;
          default: spare_pct = 100;
        endcase
        edge_beats(cursor, env.rng.range(8, 40), spare_pct, 20, 50, cursor);
        pause = env.rng.percent(50) ? TOKEN_CAP / 2 : env.rng.range(0, TOKEN_CAP / 2);
        cursor = ((cursor + SEG_COUNT - 1) / SEG_COUNT + pause) * SEG_COUNT;
      end
      wait_sent();
      toggle_run = 0;
      while (toggle_busy) env.wait_cycles(1);
      if (!apb.parse_en) enable();
      drain();
      if (name == "contract_bp" && sb.lost == 0)
        nwl_log::error("no result was dropped, so the result FIFO did not fill");
      if (name == "contract_bp") sb.check_resume_rate(name);
      $display("METRIC test=%s win_backlog_max=%0d queue_wait_max=%0d lat_fixed_min=%0d lat_fixed_max=%0d",
               name, rx.backlog_max, sb.wait_max, sb.fixed_min, sb.fixed_max);
      if (sb.queue_limit >= 0)
        $display("METRIC test=%s queued_min=%0d queued_max=%0d queued_over=%0d limit=%0d", name,
                 sb.queued_min, sb.queued_max, sb.queued_over, sb.queue_limit);
      sb.depth_latency_report(name, 0);
      if (rx.backlog_max < TOKEN_CAP - 2)
        nwl_log::error($sformatf("window backlog reached %0d, the contract allows %0d",
                                 rx.backlog_max, TOKEN_CAP - 2));
      end_checks();
    endtask

    task automatic toggle_parse();
      while (toggle_run) begin
        env.wait_cycles(env.rng.range(20, 300));
        if (toggle_run) write_reg(REG_CTRL, {31'h0, !apb.parse_en});
      end
      toggle_busy = 0;
    endtask

    // =========================================================================
    // Random program under result backpressure
    // =========================================================================
    // Random bytes, the deepest of four random candidates by the model, or a
    // protocol stack
    function nwl_packet bp_packet(int len, output int depth);
      nwl_packet                pkt;
      nwl_packet                candidate;
      bit        [WIN_BITS-1:0] window;
      int                       port = int'(env.rng.below(PORT_COUNT));
      int                       choice = int'(env.rng.below(100));
      int                       tries = (choice < 55) ? 4 : 1;
      int                       win_len = (len < WIN_BYTES) ? len : WIN_BYTES;
      int                       candidate_depth;

      depth = -1;
      for (int t = 0; t < tries; t++) begin
        if (choice >= 80) begin
          candidate = seg.gen.make(len, port);
        end else begin
          candidate = new(len, port);
          foreach (candidate.bytes[b]) candidate.bytes[b] = 8'(env.rng.next());
        end
        window = '0;
        for (int b = 0; b < win_len; b++) window[b*8+:8] = candidate.bytes[b];
        candidate_depth = nwl_rand_depth(window, win_len, int'(len > WIN_BYTES), port);
        if (candidate_depth > depth || pkt == null) begin
          depth = candidate_depth;
          pkt   = candidate;
        end
      end
      if (env.rng.percent(2)) pkt.error_segment = int'(env.rng.below(pkt.segments()));
      return pkt;
    endfunction

    function int packet_depth(nwl_packet pkt);
      bit [WIN_BITS-1:0] window = '0;
      int                win_len = (pkt.len < WIN_BYTES) ? pkt.len : WIN_BYTES;
      for (int b = 0; b < win_len; b++) window[b*8+:8] = pkt.bytes[b];
      return nwl_rand_depth(window, win_len, int'(pkt.len > WIN_BYTES), pkt.port);
    endfunction

    // Deepest of four protocol stacks by the model, or a directed case
    function nwl_packet tunnel_packet(int len, output int depth);
      nwl_packet pkt;
      nwl_packet candidate;
      int        port = int'(env.rng.below(PORT_COUNT));
      int        candidate_depth;

      depth = -1;
      if (env.rng.percent(TUNNEL_CASE_PCT)) begin
        pkt   = seg.gen.make_case(int'(env.rng.below(nwl_case_count())));
        depth = packet_depth(pkt);
      end else begin
        for (int t = 0; t < 4; t++) begin
          candidate = seg.gen.make(len, port);
          candidate_depth = packet_depth(candidate);
          if (candidate_depth > depth || pkt == null) begin
            depth = candidate_depth;
            pkt   = candidate;
          end
        end
      end
      if (env.rng.percent(2)) pkt.error_segment = int'(env.rng.below(pkt.segments()));
      return pkt;
    endfunction

    // Steps entered by the delivered results. A test of deep programs must
    // show step 11 reached by a share of them, many with ready low in their
    // span and some held on the output.
    function void depth_report(int share_min, int stalled_min, int held_min);
      string  text = "";
      longint scored = 0;
      longint reached = sb.depth_seen[STEPS_ENTERED_MAX];
      foreach (sb.depth_seen[d]) begin
        text = {text, $sformatf(" d%0d=%0d", d, sb.depth_seen[d])};
        scored += sb.depth_seen[d];
      end
      $display("METRIC test=%s delivered_steps_entered%s", name, text);
      $display("METRIC test=%s step11_delivered=%0d step11_ready_low=%0d step11_held=%0d", name,
               reached, sb.depth_stalled[STEPS_ENTERED_MAX], sb.depth_held[STEPS_ENTERED_MAX]);
      if (share_min == 0) return;
      if (scored == 0 || reached * 100 < scored * share_min)
        nwl_log::error($sformatf("%0d of %0d delivered results reached step 11, %0d%% required",
                                 reached, scored, share_min));
      if (sb.depth_stalled[STEPS_ENTERED_MAX] < stalled_min)
        nwl_log::error($sformatf(
                       "%0d results reached step 11 with ready low in their span, %0d required",
                       sb.depth_stalled[STEPS_ENTERED_MAX], stalled_min));
      if (sb.depth_held[STEPS_ENTERED_MAX] < held_min)
        nwl_log::error($sformatf("%0d results of step 11 were held on the output, %0d required",
                                 sb.depth_held[STEPS_ENTERED_MAX], held_min));
    endfunction

    // Ready pattern and alignment of one phase
    function void bp_phase(int phase);
      profile(64, 600);
      seg.small_pct = 40;
      seg.jumbo_pct = 1;
      seg.idle_pct = 5;
      seg.idle_beat_pct = 2;
      seg.garbage = 1;
      case (phase)
        0: begin
          env.mon.mode = READY_RANDOM;
          env.mon.ready_pct = 85;
        end
        1: begin
          env.mon.set_stall(100, 800, 20, 200);
          seg.align = SEG_COUNT;
        end
        2: begin
          env.mon.mode = READY_RANDOM;
          env.mon.ready_pct = 50;
          seg.align = int'(env.rng.below(SEG_COUNT));
        end
        3: env.mon.set_stall(1, 6, 1, 6);
        4: begin
          env.mon.set_stall(300, 1200, 100, 600);
          seg.size_max = 128;
        end
        default: begin
          env.mon.mode = READY_RANDOM;
          env.mon.ready_pct = 95;
          seg.align = SEG_COUNT;
        end
      endcase
      nwl_log::note($sformatf("backpressure phase %0d", phase));
    endfunction

    task automatic test_random_prog_bp();
      int          count = BP_PACKETS;
      longint      depths[DEPTH_MAX+1];
      longint      deep = 0;
      string       text;
      nwl_packet   pkt;
      int          depth;
      int          phase_len;
      bit   [31:0] value;
      bit          tunnel = (name == "tunnel12_bp");
      int unsigned base;

      void'($value$plusargs("PACKETS=%d", count));
      phase_len = (count < BP_PHASES) ? 1 : count / BP_PHASES;
      env.cycle_limit = 200_000 + 40 * count;
      if (nwl_rand_depth_load(program_path) != 0) begin
        nwl_log::error($sformatf("program %s could not be read for the depth count", program_path));
        return;
      end
      if (tunnel && nwl_case_load(case_list) != 0) begin
        nwl_log::error($sformatf("case file %s could not be read", case_list));
        return;
      end
      start_program();
      allow_res_drop = 1;
      sb.judge_drops = 1;
      sb.rate_log = 1;

      // Starts are numbered in send order from here
      if (seg.busy(env.cycle) || sb.pending.size() != 0)
        nwl_log::error("packets ahead of the numbered traffic");
      base = rx.next_seq;
      foreach (depths[d]) depths[d] = 0;
      for (int i = 0; i < count; i++) begin
        if (i % phase_len == 0) begin
          bp_phase(i / phase_len);
          if (tunnel) seg.size_min = TUNNEL_LEN_MIN;
        end
        if (tunnel) pkt = tunnel_packet(seg.pick_size(), depth);
        else pkt = bp_packet(seg.pick_size(), depth);
        if (depth < 0 || depth > DEPTH_MAX) begin
          nwl_log::error($sformatf("no parse depth for packet %0d", i));
        end else begin
          depths[depth]++;
          if (depth >= DEPTH_MAX / 2) deep++;
          sb.depth_of_seq[base+i] = depth;
        end
        send(pkt);
      end
      wait_sent();
      drain();
      if (sb.rate_log) sb.check_resume_rate(name);

      read_reg(REG_CNT_RES_DROP, value);
      if (value == 0) nwl_log::error("no result was dropped, so the overflow was not reached");
      $display(
          "METRIC test=%s bp_packets=%0d results=%0d lost=%0d drops_excused=%0d exc_none=%0d exc_no_program=%0d exc_unknown=%0d exc_truncated=%0d exc_window=%0d exc_malformed=%0d exc_no_progress=%0d exc_depth=%0d exc_rx_error=%0d",
          name, count, sb.results, sb.lost, sb.drops_excused, sb.exc_count[0], sb.exc_count[2],
          sb.exc_count[4], sb.exc_count[5], sb.exc_count[6], sb.exc_count[7], sb.exc_count[8],
          sb.exc_count[10], sb.exc_count[1]);
      text = "";
      foreach (depths[d]) text = {text, $sformatf(" d%0d=%0d", d, depths[d])};
      $display("METRIC test=%s steps_entered%s six_or_more=%0d", name, text, deep);
      sb.depth_latency_report(name, 0);
      case (name)
        "tunnel12_bp": depth_report(40, 300, 20);
        "random_deep_bp": depth_report(25, 300, 20);
        default: depth_report(0, 0, 0);
      endcase
      end_checks();
    endtask

    // =========================================================================
    // Resume rate after a stall with a few results held
    // =========================================================================
    // A single result, then a pair, is held on the output while one more
    // result reaches the skid register alone and a burst fills the result
    // FIFO. Each stall ends with ready held high until the backlog is gone.
    task automatic test_resume_rate();
      longint first;
      env.cycle_limit = 100_000;
      start_program();
      allow_res_drop = 1;
      sb.judge_drops = 1;
      sb.rate_log = 1;
      profile(128, 128);
      seg.line_rate = 0;
      env.mon.mode = READY_RANDOM;
      for (int held = 1; held <= 2; held++) begin
        env.mon.ready_pct = 0;
        first = base_segment();
        for (int k = 0; k < held; k++) seg.place_run(packet(128), first + WIN_SEGS * k);
        wait_sent();
        env.wait_cycles(2 * LATENCY_LIMIT);
        seg.place_run(packet(128), base_segment());
        wait_sent();
        env.wait_cycles(2 * LATENCY_LIMIT);
        traffic(100);
        env.wait_cycles(2 * LATENCY_LIMIT);
        env.mon.ready_pct = 100;
        env.wait_cycles(4 * LATENCY_LIMIT);
      end
      drain();
      sb.check_resume_rate(name);
      if (sb.resumes < 2)
        nwl_log::error($sformatf("%0d stalls ended with results waiting, 2 expected", sb.resumes));
      if (sb.resumes_single == 0) nwl_log::error("no stall ended with a single result held");
      end_checks();
    endtask

    // =========================================================================
    // Reset under result backpressure
    // =========================================================================
    task automatic test_reset_bp();
      longint    first_high;
      bit [31:0] value;
      env.cycle_limit = 300_000;
      start_program();
      allow_res_drop = 1;
      sb.judge_drops = 1;
      profile(64, 300);
      seg.idle_pct = 5;
      seg.garbage  = 1;
      seg.pending  = 1_000_000;

      // Reset with ready low and the result FIFO full, then an APB read in
      // the first cycle after reset while ready stays low
      env.mon.mode = READY_RANDOM;
      env.mon.ready_pct = 0;
      env.wait_cycles(400);
      first_high = env.cycle + 2 + 3;
      env.reset_window(env.cycle + 2, 3);
      read_after_reset(first_high);
      expect_commit(0, REASON_NOT_ARMED);
      env.wait_cycles(300);
      read_reg(REG_CNT_RES_DROP, value);
      if (value == 0) nwl_log::error("no result dropped with ready low after reset");
      expect_reg(REG_CTRL, 0, "CTRL after reset");

      // Second reset in the cycle where ready rises under a held pair
      env.mon.mode = READY_HIGH;
      env.reset_window(env.cycle + 1, 2);
      env.wait_cycles(40);
      env.mon.mode = READY_RANDOM;
      env.mon.ready_pct = 40;
      env.wait_cycles(400);

      // Reload and parse under random ready
      seg.pending = 0;
      wait_sent();
      env.mon.mode = READY_HIGH;
      wait_results();
      wait_idle();
      start_program();
      env.mon.mode = READY_RANDOM;
      env.mon.ready_pct = 60;
      profile(64, 600);
      seg.idle_pct = 5;
      traffic(2000);
      drain();
      end_checks();
    endtask

    // =========================================================================
    // Reset inside a burst at the contract edge
    // =========================================================================

    task automatic test_reset_burst();
      longint cursor;
      longint first_beat;
      int     length;
      env.cycle_limit = 200_000;
      start_program();
      sb.latency_check = 1;
      profile(64, 64);
      seg.line_rate = 0;
      for (int round = 0; round < 4; round++) begin
        wait_sent();
        env.wait_cycles(16);
        cursor = (env.cycle + 2) * SEG_COUNT;
        first_beat = cursor / SEG_COUNT;

        // Reset once the backlog has built up, segments still coming
        length = env.rng.range(1, 4);
        env.reset_window(first_beat + env.rng.range(8, 16), length);
        reset_read_busy = 1;
        fork
          begin
            read_after_reset(env.reset_until);
            reset_read_busy = 0;
          end
        join_none
        edge_beats(cursor, 40, (round % 2 == 0) ? 0 : 30, 20, 0, cursor);
        while (reset_read_busy) env.wait_cycles(1);
        expect_commit(0, REASON_NOT_ARMED);
        if (rx.orphans == 0 && rx.starts == 0)
          nwl_log::error("no segment reached the block after reset");

        // Parsing is off after reset, so the tables are loaded again
        wait_sent();
        wait_results();
        wait_idle();
        start_program();
      end
      profile(64, 600);
      traffic(500);
      drain();
      end_checks();
    endtask

    // INFLIGHT back to zero before the tables are written
    task automatic wait_idle();
      bit [31:0] value = 32'hFFFF_FFFF;
      for (int i = 0; i < INFLIGHT_POLLS && value != 0; i++) read_reg(REG_INFLIGHT, value);
      if (value != 0) nwl_log::error($sformatf("INFLIGHT stays at %08h with no traffic", value));
    endtask

    // =========================================================================
    // Program change by commit under traffic
    // =========================================================================
    task automatic commit_changes(string path, output int entries);
      bit [31:0] status;
      bit [31:0] crc;
      int        bank;
      wait_done();
      bank = int'(env.cref.shadow());
      load_changes(path, bank, entries);
      ucode_readback(bank, 20);
      run_check(status, crc);
      if (!status[2]) nwl_log::error($sformatf("program %s fails the check", path));
      arm(CACT_COMMIT, crc);
      strobe();
      expect_commit(1, REASON_NONE);
    endtask

    task automatic test_prog_swap();
      string     second;
      int        entries;
      bit [31:0] crc_first;
      env.cycle_limit = 300_000;
      if (!$value$plusargs("PROG2=%s", second)) begin
        nwl_log::error("no second program given (+PROG2)");
        return;
      end
      start_program();
      crc_first = env.cref.check_crc;
      sb.latency_check = 1;
      profile(64, 600);
      seg.idle_pct = 5;
      seg.garbage  = 1;
      seg.pending  = 1_000_000;
      env.wait_cycles(env.rng.range(1000, 2000));

      // Whole second program into the shadow bank, committed under traffic
      commit_program(second);
      env.wait_cycles(env.rng.range(500, 1500));

      // Back to the first program, which the old bank still holds
      revert();
      env.wait_cycles(env.rng.range(500, 1500));

      // The shadow bank holds the second program: back to the first by the
      // differing entries only, which must give the first program's CRC
      commit_changes(program_path, entries);
      $display("program change: %0d entries rewritten", entries);
      if (entries == 0) nwl_log::error("the two programs do not differ");
      if (env.cref.check_crc != crc_first)
        nwl_log::error($sformatf("CRC %08h after the partial change, %08h for the whole program",
                                 env.cref.check_crc, crc_first));
      env.wait_cycles(env.rng.range(500, 1500));

      // And to the second again in the other bank
      commit_changes(second, entries);
      env.wait_cycles(env.rng.range(500, 1500));
      seg.pending = 0;
      drain();
      end_checks();
    endtask

    // =========================================================================
    // INFLIGHT while results wait, for NO_PROGRAM, RX_ERROR and parsed packets
    // =========================================================================
    // A start is counted within INFLIGHT_LAG cycles of its beat and stays
    // counted until it leaves the last step. Ready is low for the whole phase,
    // so the results wait on the output and in the result FIFO, uncounted.
    task automatic inflight_read(string phase, longint starts_first, bit exact);
      longint    issued = env.cycle;
      int        counted = 0;
      longint    started;
      bit [31:0] value;
      int        bank = int'(env.cref.active());
      int        count;
      read_reg(REG_INFLIGHT, value);
      foreach (sb.pending[i]) if (sb.pending[i].start_beat + INFLIGHT_LAG <= issued) counted++;
      started = rx.starts - starts_first;
      count = int'(value[bank*16+:INFLIGHT_BITS]);
      if ((value & ~(32'h1FF << (bank * 16))) != 0)
        nwl_log::error($sformatf("%s: INFLIGHT %08h, bank %0d or reserved bits set", phase, value,
                                 1 - bank));
      if (exact) begin
        if (count != 0)
          nwl_log::error($sformatf("%s: INFLIGHT %0d with every packet past the steps and %0d results waiting",
                                   phase, count, sb.pending.size()));
      end else if (count < counted || count > started) begin
        nwl_log::error($sformatf("%s: INFLIGHT %0d in bank %0d, expected %0d to %0d", phase, count,
                                 bank, counted, started));
      end
      if (!exact) inflight_reads++;
    endtask

    task automatic inflight_phase(string phase, int kind);
      longint starts_first = rx.starts;
      longint results_first = sb.results;
      longint kind_first = (kind >= 0) ? sb.exc_count[kind] : 0;
      expect_reg(REG_INFLIGHT, 0, {phase, ": INFLIGHT before the phase"});
      env.mon.mode = READY_RANDOM;
      env.mon.ready_pct = 0;
      seg.pending += HELD_PACKETS;
      while (seg.busy(env.cycle)) inflight_read(phase, starts_first, 0);

      // Every result has reached the output or the result FIFO
      env.wait_cycles(LATENCY_LIMIT + 40);
      if (env.vif.res_valid == 0) nwl_log::error({phase, ": no result held on the output"});
      expect_equal({phase, ": packets waiting"}, sb.pending.size(), HELD_PACKETS);
      for (int i = 0; i < 3; i++) begin
        inflight_read(phase, starts_first, 1);
        env.wait_cycles(100);
      end

      // Results taken, count back to zero
      env.mon.mode = READY_HIGH;
      wait_results();
      env.wait_cycles(INFLIGHT_LAG);
      expect_reg(REG_INFLIGHT, 0, {phase, ": INFLIGHT after the results were taken"});
      expect_equal({phase, ": results"}, sb.results - results_first, HELD_PACKETS);
      if (kind >= 0)
        expect_equal({phase, ": results of the phase's exception"},
                     sb.exc_count[kind] - kind_first, HELD_PACKETS);
    endtask

    task automatic test_inflight_exc();
      env.cycle_limit = 100_000;
      profile(64, 128);

      // Parsing enabled but no bank committed since reset, so every packet
      // gets NO_PROGRAM and is counted in bank 0
      enable();
      inflight_phase("NO_PROGRAM", EXC_NO_PROGRAM);

      // MAC error inside every window, counted in bank 1 from the commit on
      commit_program(program_path);
      wait_done();
      seg.error_pct = 100;
      inflight_phase("RX_ERROR", EXC_RX_ERROR);

      seg.error_pct = 0;
      inflight_phase("parsed", -1);
      if (inflight_reads < 9) nwl_log::error("too few INFLIGHT reads while packets were sent");
      drain();
      end_checks();
    endtask

    // =========================================================================
    // Random commits and reverts under line-rate traffic
    // =========================================================================
    // CMD table reads of the shadow bank, back to back from the cycle after
    // the accepted strobe until one is accepted. Returns the cycles from the
    // strobe to the setup phase of the accepted read.
    task automatic probe_writable(output longint took);
      nwl_apb_req req;
      longint     strobe_cycle = env.cref.strobe_cycle;
      int         bank = int'(env.cref.shadow());
      took = -1;
      for (int i = 0; i < PROBE_LIMIT; i++) begin
        req = new();
        req.write = 1;
        req.addr = REG_CMD;
        req.wdata = 32'h0000_0002 | (env.rng.below(PORT_COUNT) << 8) | (bank[0] ? CMD_BANK : 0);
        req.strb = 4'hF;
        apb.access(req);
        if (!req.slverr) begin
          took = req.setup_cycle - strobe_cycle;
          return;
        end
      end
      nwl_log::error($sformatf("shadow bank %0d not writable %0d probes after the strobe of cycle %0d",
                               bank, PROBE_LIMIT, strobe_cycle));
    endtask

    // The long mix sends mostly tunnel stacks in 128- to 256-byte frames, so
    // that most packets are parsed through step 11, and some 64-byte frames
    task automatic test_commit_random(int size, bit long_mix = 0);
      int        rounds = long_mix ? LONG_COMMIT_ROUNDS : COMMIT_ROUNDS;
      real       frame_mean = real'(size);
      int        version = 1;
      int        bank;
      int        entries;
      int        count;
      int        choice;
      bit        legal;
      bit        pass;
      bit        crc_wrong;
      bit [31:0] status;
      bit [31:0] crc;
      longint    took;
      longint    writable_max = 0;
      longint    writable_sum = 0;
      longint    probes = 0;
      longint    commits = 0;
      longint    reverts = 0;
      longint    reverts_draining = 0;
      longint    check_failed = 0;
      longint    crc_mismatch = 0;
      longint    in_use = 0;
      longint    illegal = 0;
      longint    restored = 0;
      int        rewrite_pct = long_mix ? LONG_REWRITE_PCT : 90;
      int        rewrite_max = long_mix ? LONG_REWRITE_MAX : 4;

      void'($value$plusargs("COMMITS=%d", rounds));
      env.cycle_limit = 400_000 + 2_000 * rounds;
      env.watchdog_limit = 4000;
      start_program();
      wait_done();
      load_bank(program_path, int'(env.cref.shadow()));
      sb.latency_check = 1;
      rx.count_sensitive = 1;
      if (!long_mix) begin
        profile(size, size);
      end else begin
        profile(LONG_LEN_MIN, LONG_LEN_MAX);
        seg.short_pct = LONG_SHORT_PCT;
        seg.short_len = LONG_SHORT_LEN;
        seg.gen.tunnel_pct = LONG_TUNNEL_PCT;
        rx.count_late = 1;
        frame_mean = (LONG_SHORT_PCT * LONG_SHORT_LEN +
                      (100 - LONG_SHORT_PCT) * (LONG_LEN_MIN + LONG_LEN_MAX) / 2.0) / 100.0;
      end
      seg.pending = 1_000_000_000;
      env.wait_cycles(200);

      for (int round = 0; round < rounds; round++) begin
        bank = int'(env.cref.shadow());
        choice = int'(env.rng.below(100));

        // REVERT to the image the shadow bank still holds
        if (choice < 12 && env.cref.committed[bank]) begin
          revert();
          reverts++;
          probe_writable(took);
        end else begin
          // Rewrite, mostly legal, then a new version stamp and a check.
          // The long mix starts every image from the program, with fewer
          // rewrites, and writes the changes once. Rewrites that pile up
          // soon end most parses in the first steps.
          legal = env.rng.percent(88);
          count = env.rng.range(1, rewrite_max);
          rewrite_stamp(bank, env.rng.percent(rewrite_pct), count, legal, version, long_mix, illegal,
                        entries);
          version = (version % NWL_VERSION_LAST) + 1;
          run_check(status, crc);
          pass = status[2];
          crc_wrong = pass && env.rng.percent(3);
          arm(CACT_COMMIT, crc_wrong ? ~nwl_model_crc(bank) : nwl_model_crc(bank));
          strobe();
          if (!pass) begin
            expect_commit(0, REASON_CHECK_FAILED);
            check_failed++;

            // Back to a legal image: the active bank's entries where they differ
            if (nwl_model_copy_bank(bank, 1 - bank) < 0) nwl_log::error("model bank copy failed");
            copy_entries(bank, 1 - bank, entries);
            restored += entries;
            continue;
          end
          if (crc_wrong) begin
            expect_commit(0, REASON_CRC_MISMATCH);
            crc_mismatch++;
            continue;
          end
          expect_commit(1, REASON_NONE);
          commits++;

          // Compared with the commit reference when read
          read_reg(REG_COMMIT_SEQ, status);
          read_reg(REG_EPOCH, status);
          read_reg(REG_BANK_STATUS, status);

          // At times a second strobe while the old bank drains: COMMIT is
          // refused and REVERT accepted
          if (env.rng.percent(8)) begin
            bit draining = env.cref.draining;
            arm(CACT_COMMIT, crc);
            strobe_local();
            if (draining && env.cref.last_reason == REASON_BANK_IN_USE) in_use++;
          end
          if (env.rng.percent(8) && env.cref.draining) begin
            revert();
            reverts++;
            reverts_draining++;
          end
          probe_writable(took);
        end
        if (took >= 0) begin
          probes++;
          writable_sum += took;
          if (took > writable_max) writable_max = took;
        end
      end

      seg.pending = 0;
      drain();
      $display("METRIC test=%s rounds=%0d commits=%0d reverts=%0d reverts_draining=%0d check_failed=%0d crc_mismatch=%0d bank_in_use=%0d illegal_rewrites=%0d restored_entries=%0d",
               name, rounds, commits, reverts, reverts_draining, check_failed, crc_mismatch,
               in_use, illegal, restored);
      $display("METRIC test=%s strobes=%0d accepted=%0d epoch=%0d checks=%0d",
               name, env.cref.strobes, env.cref.accepted_count, env.cref.epoch, env.cref.checks);
      $display("METRIC test=%s parsed=%0d bank_sensitive=%0d", name, rx.parsed, rx.sensitive);
      if (rx.sensitive * 10 < rx.parsed)
        nwl_log::error($sformatf("only %0d of %0d parsed results depend on the bank", rx.sensitive,
                                 rx.parsed));
      $display("METRIC test=%s drains=%0d done_low_min=%0d done_low_max=%0d limit=%0d",
               name, env.cref.drains, env.cref.drain_min, env.cref.drain_max, DRAIN_LIMIT);
      $display("METRIC test=%s writable_probes=%0d writable_max=%0d writable_mean=%0.1f limit=%0d",
               name, probes, writable_max, probes == 0 ? 0.0 : real'(writable_sum) / real'(probes),
               DRAIN_LIMIT);
      if (writable_max > DRAIN_LIMIT)
        nwl_log::error($sformatf("shadow bank writable %0d cycles after a strobe, limit %0d",
                                 writable_max, DRAIN_LIMIT));
      if (check_failed == 0) nwl_log::error("no commit was refused for a failed check");
      if (commits < rounds / 2) nwl_log::error($sformatf("only %0d commits accepted", commits));
      if (long_mix) late_report();
      line_rate_check(156.25 / (frame_mean + FRAME_OVERHEAD));
      end_checks();
    endtask

    // Step 11 entered by a share of the delivered results, and the version
    // stamp of step 11 shown by a share of the results of COMMIT epochs
    function void late_report();
      $display("METRIC test=%s late_parsed=%0d step11_entered=%0d step11_sensitive=%0d", name,
               rx.late_parsed, rx.late_entered, rx.late_sensitive);
      $display(
          "METRIC test=%s commit_results=%0d commit_stamped=%0d drain_results=%0d drain_stamped=%0d",
          name, rx.commit_parsed, rx.commit_stamped, rx.drain_parsed, rx.drain_stamped);
      depth_report(LONG_STEP11_PCT, 0, 0);
      if (rx.commit_parsed == 0 || rx.commit_stamped * 100 < rx.commit_parsed * LONG_STAMP_PCT)
        nwl_log::error($sformatf(
                       "%0d of %0d results of COMMIT epochs show their version at step 11, %0d%% required",
                       rx.commit_stamped,
                       rx.commit_parsed,
                       LONG_STAMP_PCT
                       ));
      if (rx.drain_stamped == 0)
        nwl_log::error("no result started during a drain shows its version at step 11");
    endfunction

    // =========================================================================
    // Window FIFO drops under commits and reverts
    // =========================================================================
    // CMD write or read repeated from the current cycle until it is accepted.
    // Returns the cycles from the last accepted strobe to the setup phase of
    // the accepted one, and whether an earlier one was rejected.
    task automatic probe_cmd(bit [31:0] command, output longint took, output bit met);
      nwl_apb_req req;
      took = -1;
      met  = 0;
      for (int i = 0; i < PROBE_LIMIT; i++) begin
        req = new();
        req.write = 1;
        req.addr = REG_CMD;
        req.wdata = command;
        req.strb = 4'hF;
        apb.access(req);
        if (!req.slverr) begin
          took = req.setup_cycle - env.cref.strobe_cycle;
          return;
        end
        met = 1;
      end
      nwl_log::error($sformatf("CMD %08h rejected %0d times after the strobe of cycle %0d",
                               command, PROBE_LIMIT, env.cref.strobe_cycle));
    endtask

    // Next image of a bank: its own program with a new version stamp. The
    // changed microcode words are written highest step first, so that a
    // packet of the old epoch still in the late steps would read a new word.
    // With probe set the first entry is written as soon as the bank is free.
    task automatic stamp_next(int bank, int version, bit probe, output longint took,
                              output bit met);
      int unsigned            keys   [$];
      bit [TBL_DATA_BITS-1:0] images [$];
      int                     order  [$];
      took = -1;
      met  = 0;
      if (nwl_model_version(bank, version) < 0) begin
        nwl_log::error($sformatf("model version stamp %0d failed in bank %0d", version, bank));
        return;
      end

      void'(nwl_model_list_bank(bank));
      list_changes(bank, keys, images);

      // Microcode from step 11 down, then the other tables
      for (int step = STEP_COUNT - 1; step >= 0; step--)
        foreach (keys[i]) if (keys[i][1:0] == 2'd0 && int'(keys[i][7:4]) == step) order.push_back(i);
      foreach (keys[i]) if (keys[i][1:0] != 2'd0) order.push_back(i);
      if (order.size() == 0) begin
        nwl_log::error($sformatf("version %0d changes no entry of bank %0d", version, bank));
        return;
      end
      nwl_log::note($sformatf("version %0d of bank %0d: %0d entries", version, bank, order.size()));

      foreach (order[n]) begin
        int unsigned key = keys[order[n]];
        if (n == 0 && probe) begin
          bit [31:0] command = key | (bank[0] ? CMD_BANK : 0) | CMD_WRITE;
          for (int w = 0; w < entry_words(command); w++) begin
            write_reg(REG_DATA0 + 12'(4 * w), images[order[n]][w*32+:32]);
            data_regs[w] = images[order[n]][w*32+:32];
          end
          probe_cmd(command, took, met);
          bank_image[bank][key] = images[order[n]];
        end else begin
          write_entry(bank, key, images[order[n]]);
        end
      end
    endtask

    // Drains and drops after the run. A rise of o_commit_done may not come
    // before the last kept packet of the old epoch could have left the
    // steps: the completion beat of its window, its wait behind the kept
    // windows in a window FIFO that issues two a cycle, and twelve steps.
    function void drop_drain_report(longint round_first[$], longint round_last[$],
                                    longint round_strobe[$]);
      nwl_fate_log_t kept[$];
      nwl_fate_log_t record;
      longint        exit_last[int];
      longint        backlog = 0;
      longint        beat = -1;
      longint        exit_cycle;
      longint        floor;
      longint        slack_min = -1;
      longint        exit_slack_min = -1;
      longint        first_drop;
      longint        last_drop;
      int            index;
      int            onset = 0;
      int            ending = 0;
      int            among = 0;
      int            outside = 0;
      int            both_epochs = 0;
      bit            epoch_seen[int];

      if (env.cref.accepted_count >= 2 ** EPOCH_BITS)
        nwl_log::error("the epoch wrapped, so drains cannot be told apart by epoch");

      // Kept windows in completion order, oldest first within a beat
      foreach (sb.fates[i]) begin
        if (!sb.fates[i].kept) continue;
        record = sb.fates[i];
        kept.push_back(record);
        index = kept.size() - 1;
        while (index > 0 && (kept[index-1].done_beat > record.done_beat ||
                             (kept[index-1].done_beat == record.done_beat &&
                              kept[index-1].seq > record.seq))) begin
          kept[index] = kept[index-1];
          index--;
        end
        kept[index] = record;
      end
      foreach (kept[i]) begin
        if (kept[i].done_beat != beat) begin
          if (beat >= 0) backlog -= ENGINE_COUNT * (kept[i].done_beat - beat);
          if (backlog < 0) backlog = 0;
          beat = kept[i].done_beat;
        end
        exit_cycle = beat + backlog / ENGINE_COUNT + STEPS_EXIT_MIN;
        backlog++;
        if (!exit_last.exists(int'(kept[i].epoch)) || exit_cycle > exit_last[int'(kept[i].epoch)])
          exit_last[int'(kept[i].epoch)] = exit_cycle;
      end

      foreach (env.cref.drain_log[d]) begin
        nwl_drain_log_t drain = env.cref.drain_log[d];
        floor = drain.strobe + 1 + STAMP_LAG;
        if (exit_last.exists(int'(drain.epoch)) && exit_last[int'(drain.epoch)] > floor)
          floor = exit_last[int'(drain.epoch)];
        if (drain.rise < floor)
          nwl_log::error($sformatf(
                         "o_commit_done rose in cycle %0d after the strobe of cycle %0d, before the last kept packet of epoch %0d could leave the steps (cycle %0d)",
                         drain.rise, drain.strobe, drain.epoch, floor));
        if (slack_min < 0 || drain.rise - floor < slack_min) slack_min = drain.rise - floor;
        if (floor > drain.strobe + 1 + STAMP_LAG &&
            (exit_slack_min < 0 || drain.rise - floor < exit_slack_min))
          exit_slack_min = drain.rise - floor;
      end

      // Each strobe against the first and last drop of its burst
      foreach (round_first[r]) begin
        first_drop = -1;
        last_drop = -1;
        epoch_seen.delete();
        foreach (sb.fates[i]) begin
          if (sb.fates[i].kept || sb.fates[i].done_beat < round_first[r] ||
              sb.fates[i].done_beat > round_last[r] + DROP_GAP)
            continue;
          if (first_drop < 0) first_drop = sb.fates[i].done_beat;
          last_drop = sb.fates[i].done_beat;
          epoch_seen[int'(sb.fates[i].epoch)] = 1;
        end
        if (first_drop < 0) continue;
        if (epoch_seen.num() > 1) both_epochs++;
        if (round_strobe[r] >= first_drop - DROP_EDGE && round_strobe[r] <= first_drop + DROP_EDGE)
          onset++;
        if (round_strobe[r] >= last_drop - DROP_EDGE && round_strobe[r] <= last_drop + DROP_EDGE)
          ending++;
        if (round_strobe[r] > first_drop && round_strobe[r] < last_drop) among++;
        else outside++;
      end

      $display("METRIC test=%s drains=%0d done_low_min=%0d done_low_max=%0d limit=%0d rise_slack_min=%0d exit_slack_min=%0d",
               name, env.cref.drain_log.size(), env.cref.drain_min, env.cref.drain_max,
               DRAIN_LIMIT, slack_min, exit_slack_min);
      $display("METRIC test=%s strobes_at_first_drop=%0d strobes_at_last_drop=%0d strobes_among_drops=%0d strobes_outside=%0d drops_of_two_epochs=%0d",
               name, onset, ending, among, outside, both_epochs);
      if (onset == 0 || ending == 0 || among == 0)
        nwl_log::error("strobes did not meet the first drop, the last drop and the drops between");
      if (both_epochs == 0) nwl_log::error("no burst dropped windows of both epochs of a strobe");
    endfunction

    // Bursts of four starts a beat overflow the window FIFO while COMMIT and
    // REVERT strobes fall around the drops. Bank 0 holds the standard
    // program and bank 1 the tunnel program, with a new version stamp at
    // every commit of bank 1. After each strobe the shadow bank is written
    // as soon as it is free, and after each burst a contract tail shows the
    // losses.
    task automatic test_win_overflow_commit();
      string     second;
      int        version = 1;
      int        bank;
      int        beats;
      int        offset;
      int        place;
      longint    burst_first;
      longint    target;
      longint    took;
      longint    drains_before;
      longint    drops_before = 0;
      longint    round_first[$];
      longint    round_last[$];
      longint    round_strobe[$];
      longint    writable_max = 0;
      longint    writable_sum = 0;
      longint    probes_met = 0;
      longint    reverts = 0;
      longint    commits = 0;
      longint    reverts_draining = 0;
      longint    commits_in_use = 0;
      bit        met;
      bit        revert_now;
      bit        revert_next = 0;
      bit        prepared = 0;
      bit        pin;
      bit        second_revert;
      bit [31:0] status;
      bit [31:0] crc = 0;
      bit [31:0] value;
      bit [31:0] irq_expected;

      if (!$value$plusargs("PROG2=%s", second)) begin
        nwl_log::error("no second program given (+PROG2)");
        return;
      end
      env.cycle_limit = 100_000 + 3_000 * DROP_ROUNDS;
      start_program();
      wait_done();
      if (nwl_model_load_bank(int'(env.cref.shadow()), second) != 0)
        nwl_log::error($sformatf("program %s could not be loaded by the model", second));
      allow_win_drop = 1;
      sb.fate_log = 1;
      env.cref.floor_by_test = 1;
      rx.count_sensitive = 1;
      sb.latency_check = 1;
      write_reg(REG_IRQ_ENABLE, IRQ_WIN_DROP | IRQ_DRAIN_DONE);

      for (int round = 0; round < DROP_ROUNDS; round++) begin
        // Action armed before the burst
        bank = int'(env.cref.shadow());
        revert_now = revert_next;
        if (revert_now) begin
          arm(CACT_REVERT, 0);
        end else begin
          if (!prepared) begin
            stamp_next(bank, version, 0, took, met);
            version = (version % NWL_VERSION_LAST) + 1;
          end
          run_check(status, crc);
          if (!status[2]) nwl_log::error($sformatf("round %0d: bank %0d fails the check", round, bank));
          arm(CACT_COMMIT, crc);
        end

        // Burst, with the strobe at the first drops, the last drops, among
        // them, or anywhere from just before the burst to the FIFO's drain
        beats = env.rng.range(DROP_BURST_MIN, DROP_BURST_MAX);
        place = int'(env.rng.below(4));
        case (place)
          0: offset = DROP_FILL_BEATS + env.rng.range(-DROP_EDGE, DROP_EDGE);
          1: offset = beats + env.rng.range(-DROP_EDGE, DROP_EDGE);
          2: offset = env.rng.range(DROP_FILL_BEATS, beats);
          default: offset = env.rng.range(-DROP_EDGE, beats + DROP_FILL_BEATS);
        endcase
        wait_sent();
        profile(64, 64);
        seg.contract = 0;
        seg.line_rate = 0;
        rx.loss_allowed = 1;
        burst_first = env.cycle + 1;
        target = burst_first + offset;
        if (target < env.cycle + 2) target = env.cycle + 2;
        pin = !env.rng.percent(DROP_LOCAL_PCT);
        if (pin) apb.commit_at = target;
        seg.pending += beats * MAX_STARTS;
        if (pin) begin
          while (env.cycle < target) env.wait_cycles(1);
        end else begin
          while (env.cycle < target - 2) env.wait_cycles(1);
          strobe_local();
        end
        expect_commit(1, REASON_NONE);
        if (revert_now) reverts++;
        else commits++;
        round_first.push_back(burst_first);
        round_last.push_back(burst_first + beats - 1);
        round_strobe.push_back(env.cref.strobe_cycle);
        read_reg(REG_EPOCH, value);
        read_reg(REG_BANK_STATUS, value);

        // Second strobe while the old bank drains: REVERT is accepted and
        // COMMIT refused with BANK_IN_USE
        if (env.rng.percent(DROP_SECOND_PCT)) begin
          second_revert = env.rng.percent(50);
          target = env.cref.strobe_cycle + env.rng.range(DROP_SECOND_MIN, DROP_SECOND_MAX);
          drains_before = env.cref.drains;
          arm(second_revert ? CACT_REVERT : CACT_COMMIT, crc);
          strobe_pin(int'(target - env.cycle));
          if (env.cref.drains == drains_before) begin
            if (second_revert) begin
              expect_commit(1, REASON_NONE);
              reverts_draining++;
            end else begin
              expect_commit(0, REASON_BANK_IN_USE);
              commits_in_use++;
            end
          end else begin
            read_reg(REG_COMMIT_STATUS, value);
          end
          read_reg(REG_BANK_STATUS, value);
        end

        // Shadow bank written as soon as it is free, unless the next round
        // reverts to its image. Bank 0 keeps its first image, because a new
        // version stamp rewrites every word of the standard program. The
        // model takes the new image only once every window of the old epoch
        // has completed.
        while (env.cycle <= env.cref.strobe_cycle + WAIT_LIMIT + 1) env.wait_cycles(1);
        bank = int'(env.cref.shadow());
        revert_next = env.cref.committed[bank] && (bank == 0 || env.rng.percent(DROP_REVERT_PCT));
        if (revert_next) begin
          probe_cmd(32'h0000_0002 | (env.rng.below(PORT_COUNT) << 8) | (bank[0] ? CMD_BANK : 0),
                    took, met);
        end else begin
          stamp_next(bank, version, 1, took, met);
          version = (version % NWL_VERSION_LAST) + 1;
        end
        prepared = !revert_next;
        if (met) begin
          probes_met++;
          writable_sum += took;
          if (took > writable_max) writable_max = took;
        end

        // Contract tail, then drops, INFLIGHT and interrupts of the round
        wait_sent();
        env.wait_cycles(DROP_GAP);
        rx.loss_allowed = 0;
        profile(64, 128);
        traffic(DROP_TAIL);
        wait_results();
        env.wait_cycles(INFLIGHT_LAG);
        read_reg(REG_CNT_WIN_DROP, value);
        expect_equal($sformatf("round %0d: CNT_WIN_DROP", round), value,
                     sb.lost_since_reset - rx.start_drops);
        if (value == drops_before)
          nwl_log::error($sformatf("round %0d: no window was dropped", round));
        drops_before = value;
        expect_reg(REG_INFLIGHT, 0, $sformatf("round %0d: INFLIGHT", round));
        irq_expected = rx.irq_expected() | env.cref.irq | IRQ_WIN_DROP;
        expect_reg(REG_IRQ_STATUS, irq_expected, $sformatf("round %0d: IRQ_STATUS", round));
        if (!env.vif.irq) nwl_log::error($sformatf("round %0d: o_irq low with WIN_DROP enabled", round));
        if (round < DROP_ROUNDS - 1) begin
          write_reg(REG_IRQ_STATUS, IRQ_ALL);
          env.wait_cycles(2);
          if (env.vif.irq)
            nwl_log::error($sformatf("round %0d: o_irq high after IRQ_STATUS was cleared", round));
        end
      end

      drain();
      read_reg(REG_CNT_WIN_DROP, value);
      if (value == 0) nwl_log::error("no window was dropped, so the overflow was not reached");
      drop_drain_report(round_first, round_last, round_strobe);
      $display("METRIC test=%s rounds=%0d commits=%0d reverts=%0d reverts_draining=%0d commits_in_use=%0d win_drops=%0d",
               name, DROP_ROUNDS, commits, reverts, reverts_draining, commits_in_use, value);
      $display("METRIC test=%s writable_probes=%0d writable_max=%0d writable_mean=%0.1f limit=%0d",
               name, probes_met, writable_max,
               probes_met == 0 ? 0.0 : real'(writable_sum) / real'(probes_met), DRAIN_LIMIT);
      $display("METRIC test=%s parsed=%0d bank_sensitive=%0d", name, rx.parsed, rx.sensitive);
      if (writable_max > DRAIN_LIMIT)
        nwl_log::error($sformatf("shadow bank writable %0d cycles after a strobe, limit %0d",
                                 writable_max, DRAIN_LIMIT));
      if (reverts == 0 || reverts_draining == 0 || commits_in_use == 0)
        nwl_log::error("no REVERT round, REVERT during a drain or COMMIT refused in a drain");
      if (rx.sensitive * 100 < rx.parsed * DROP_SENSITIVE_PCT)
        nwl_log::error($sformatf("only %0d of %0d parsed results depend on the bank", rx.sensitive,
                                 rx.parsed));
      end_checks();
    endtask
  endclass

endpackage
