// =============================================================================
// nwl_tb_ecc_pkg.sv : Microcode bit flip and ECC tests
// =============================================================================

package nwl_tb_ecc_pkg;
  import nwl_pkg::*;
  import nwl_tb_pkg::*;
  import nwl_tb_regs_pkg::*;
  import nwl_tb_test_pkg::*;
  import nwl_tb_commit_pkg::*;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  import "DPI-C" function void nwl_model_ecc_clear();
  import "DPI-C" function int nwl_model_ecc_flip(
    input int     bank,
    input int     step,
    input int     engine,
    input int     index,
    input int     bit_index,
    input longint read_edge
  );
  import "DPI-C" function int nwl_model_ecc_word(
    input  int           bank,
    input  int           step,
    input  int           engine,
    input  int           index,
    input  longint       read_edge,
    output int           chunk,
    output bit [UC_BITS-1:0] data
  );
  import "DPI-C" function void nwl_model_parse_ecc(
    input  int          bank,
    input  int          engine,
    input  longint      edge0,
    input  int          step_cycles,
    input  bit [1023:0] window,
    input  int          win_len,
    input  int          long_pkt,
    input  int          port,
    input  int          prog_ok,
    input  int          rx_error,
    output bit [ 511:0] key,
    output bit [ 191:0] map,
    output int          map_count,
    output int          end_offset,
    output int          exc_kind,
    output int          exc_step,
    output int          exc_type,
    output int          exc_offset,
    output int          steps_read,
    output bit [  47:0] reads,
    output int          corr_steps,
    output int          uncorr_steps
  );

  // ===========================================================================
  // Constants
  // ===========================================================================
  // The read of step k latches at the edge 99 - 8k edges before the result is
  // valid, and the monitor sees a result in the cycle after that edge
  localparam int READ_TO_SEEN = 100;
  localparam longint EDGE_LAST = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int FLIP_CYCLES = 600;
  localparam int CLEAR_CYCLES = 300;
  localparam int SETTLE_CYCLES = 240;
  localparam int START_CYCLES = 300;
  localparam int ENGINES = 2;
  localparam int MIDDLE_STEP = 5;
  localparam int LINE_SIZE = 64;
  localparam int TRAFFIC_CYCLES = 2000;
  localparam bit [31:0] IRQ_ECC_BITS = IRQ_ECC_CORR | IRQ_ECC_UNCORR;

  // ECC_LOG fields
  localparam bit [31:0] LOG_VALID = 32'h1;
  localparam bit [31:0] LOG_UNCORR = 32'h2;
  localparam bit [31:0] LOG_TABLE = 32'h4;

  function automatic bit [31:0] log_word(bit uncorr, bit table_read, int engine, int bank,
                                         int step, int index, int chunk);
    return LOG_VALID | (uncorr ? LOG_UNCORR : 0) | (table_read ? LOG_TABLE : 0) |
        (32'(engine) << 3) | (32'(bank) << 4) | (32'(step) << 8) | (32'(index) << 12) |
        (32'(chunk) << 16);
  endfunction

  // ===========================================================================
  // Scoreboard: every result predicted with the flips its reads saw
  // ===========================================================================
  class nwl_ecc_scoreboard extends nwl_scoreboard;
    longint    corr_reads;
    longint    uncorr_reads;
    longint    ecc_results;
    longint    phase_errors;
    bit [31:0] irq_events;

    // First error since the log was cleared, by read edge, step, engine
    longint    clear_edge;
    bit        log_valid;
    longint    log_edge;
    int        log_step;
    int        log_engine;
    bit [31:0] log_value;

    function new();
      super.new();
      clear_edge = 0;
    endfunction

    function void log_clear(longint read_edge);
      clear_edge = read_edge;
      log_valid = 0;
      log_value = 0;
    endfunction

    function void note_error(longint read_edge, int step, int engine, int bank, int index, bit uncorr);
      bit [UC_BITS-1:0] data;
      int               chunk;
      phase_errors++;
      irq_events |= uncorr ? IRQ_ECC_UNCORR : IRQ_ECC_CORR;
      if (read_edge < clear_edge) return;
      if (log_valid && (read_edge > log_edge || (read_edge == log_edge && (step > log_step ||
          (step == log_step && engine >= log_engine)))))
        return;
      void'(nwl_model_ecc_word(bank, step, engine, index, read_edge, chunk, data));
      log_valid = 1;
      log_edge = read_edge;
      log_step = step;
      log_engine = engine;
      log_value = log_word(uncorr, 0, engine, bank, step, index, chunk);
    endfunction

    virtual function nwl_expect_t adjust(nwl_expect_t entry, longint seen);
      bit [KEY_BITS-1:0] key;
      bit [MAP_BITS-1:0] map;
      bit [47:0]         reads;
      int map_count, end_offset, kind, step, hdr_type, offset, steps_read;
      int corr_steps, uncorr_steps;
      longint edge0 = seen - READ_TO_SEEN;
      int bank = int'(entry.epoch[0]);

      if (entry.fate == FATE_LOSE || !entry.prog_ok || entry.rx_error) return entry;
      nwl_model_parse_ecc(bank, entry.engine, edge0, STEP_CYCLES, entry.window, entry.len,
                          int'(entry.long_pkt), entry.port, 1, 0, key, map, map_count,
                          end_offset, kind, step, hdr_type, offset, steps_read, reads,
                          corr_steps, uncorr_steps);
      if (kind < 0) begin
        nwl_log::error($sformatf("seq %0d: no ECC parse", entry.seq));
        return entry;
      end
      entry.key = key;
      entry.map = map;
      entry.map_count = map_count;
      entry.end_offset = end_offset;
      entry.exc_kind = kind;
      entry.exc_step = step;
      entry.exc_type = hdr_type;
      entry.exc_offset = offset;
      if (kind == EXC_ECC) ecc_results++;
      for (int s = 0; s < steps_read; s++) begin
        if (corr_steps[s] || uncorr_steps[s]) begin
          if (corr_steps[s]) corr_reads++;
          else uncorr_reads++;
          note_error(edge0 + s * STEP_CYCLES, s, entry.engine, bank, int'(reads[s*4+:4]),
                     uncorr_steps[s]);
        end
      end
      return entry;
    endfunction
  endclass

  // ===========================================================================
  // Tests
  // ===========================================================================
  class nwl_ecc_test extends nwl_commit_test;
    nwl_ecc_scoreboard esb;
    longint            flips;

    function new(virtual nwl_tb_if vif);
      super.new(vif);
      if (name.substr(0, 3) == "ecc_") begin
        esb = new();
        env.sb = esb;
        env.rx.sb = esb;
        env.mon.sb = esb;
        sb = esb;
      end
    endfunction

    virtual task run_extra(output bit found);
      found = 1;
      case (name)
        "ecc_single_data": test_traffic(0, 0);
        "ecc_single_code": test_traffic(0, 1);
        "ecc_double_data": test_traffic(1, 0);
        "ecc_double_code": test_traffic(1, 1);
        "ecc_cmd_read": test_cmd_read();
        "ecc_check": test_check();
        default: super.run_extra(found);
      endcase
    endtask

    virtual function void ecc_update();
      if (esb == null) return;
      ecc_corr_reads = esb.corr_reads;
      ecc_uncorr_reads = esb.uncorr_reads;
      ecc_irq = esb.irq_events;
      ecc_log = esb.log_value;
    endfunction

    // =========================================================================
    // Flips, in the RTL copy through the backdoor and in the model
    // =========================================================================
    // Stored bit of a chunk: a data bit, or a code bit above 63
    function int stored_bit(int chunk, bit code);
      return chunk * UC_CW_BITS + (code ? UC_CHUNK_BITS + int'(env.rng.below(UC_CODE_BITS)) :
                                          int'(env.rng.below(UC_CHUNK_BITS)));
    endfunction

    // One or two bits of a chunk, of the same kind
    function void pick_bits(bit two_bits, bit code, output int chunk, output int bits[$]);
      int second;
      chunk = int'(env.rng.below(UC_CHUNKS));
      bits.delete();
      bits.push_back(stored_bit(chunk, code));
      if (two_bits) begin
        do second = stored_bit(chunk, code); while (second == bits[0]);
        bits.push_back(second);
      end
    endfunction

    // Flips seen by reads from the next edge on
    task automatic flip(int bank, int step, int engine, int index, int bits[$], bit two_bits,
                        bit code);
      foreach (bits[i]) begin
        env.vif.flip_step = step;
        env.vif.flip_bank = bank;
        env.vif.flip_engine = engine;
        env.vif.flip_index = index;
        env.vif.flip_bit = bits[i];
        env.vif.flip_req = 1;
        #1;
        env.vif.flip_req = 0;
        #1;
        if (nwl_model_ecc_flip(bank, step, engine, index, bits[i], env.cycle) != 0)
          nwl_log::error("model refused a flip");
      end
      env.vif.flip_double = two_bits;
      env.vif.flip_code = code;
      env.vif.flip_count++;
      flips++;
      nwl_log::note($sformatf("flip bank %0d step %0d engine %0d index %0d bits %p from edge %0d",
                              bank, step, engine, index, bits, env.cycle));
    endtask

    // ECC_LOG and the ECC interrupt bits cleared while no error is due
    task automatic clear_ecc();
      write_reg(REG_ECC_LOG, LOG_VALID);
      write_reg(REG_IRQ_STATUS, IRQ_ECC_BITS);
      if (esb != null) begin
        esb.log_clear(env.cycle);
        esb.irq_events = 0;
      end
    endtask

    task automatic expect_ecc_irq(bit [31:0] bits, string what);
      bit [31:0] value;
      read_reg(REG_IRQ_STATUS, value);
      if ((value & IRQ_ECC_BITS) != bits || value[0])
        nwl_log::error($sformatf("%s: IRQ_STATUS %08h, expected ECC bits %03h and TBL_ERR clear",
                                 what, value, bits));
    endtask

    task automatic expect_ecc_counters(string what);
      expect_reg(REG_CNT_ECC_CORR, 32'(esb.corr_reads), {what, ": CNT_ECC_CORR"});
      expect_reg(REG_CNT_ECC_UNCORR, 32'(esb.uncorr_reads), {what, ": CNT_ECC_UNCORR"});
    endtask

    // =========================================================================
    // Flips in the active bank under line-rate traffic
    // =========================================================================
    // One word of one engine's copy disturbed, read back after a while
    task automatic traffic_phase(int step, int engine, bit two_bits, bit code);
      int        bank = int'(env.cref.active());
      int        index = int'(env.rng.below(2));
      int        chunk;
      int        bits   [$];
      string     what = $sformatf("step %0d engine %0d index %0d", step, engine, index);
      bit [31:0] expected_irq = two_bits ? IRQ_ECC_UNCORR : IRQ_ECC_CORR;

      clear_ecc();
      esb.phase_errors = 0;
      env.wait_cycles(8);
      pick_bits(two_bits, code, chunk, bits);
      flip(bank, step, engine, index, bits, two_bits, code);
      env.wait_cycles(FLIP_CYCLES);
      if (esb.phase_errors == 0)
        nwl_log::error($sformatf("%s: no packet read the flipped word", what));
      if (!esb.log_valid) nwl_log::error($sformatf("%s: no error predicted for the log", what));
      expect_reg(REG_ECC_LOG, esb.log_value, {what, ": ECC_LOG"});
      expect_ecc_irq(expected_irq, what);

      // Clear while errors keep coming: the next one is recorded
      write_reg(REG_ECC_LOG, LOG_VALID);
      esb.log_clear(env.cycle);
      env.wait_cycles(CLEAR_CYCLES);
      expect_reg(REG_ECC_LOG, esb.log_value, {what, ": ECC_LOG cleared under errors"});

      flip(bank, step, engine, index, bits, two_bits, code);
      env.wait_cycles(SETTLE_CYCLES);
      expect_ecc_counters(what);
      $display("phase %s %0s %0s: %0d error reads, %0d ECC results so far", what,
               two_bits ? "double" : "single", code ? "code" : "data", esb.phase_errors,
               esb.ecc_results);
    endtask

    // The same word in both engines' copies, so errors of the two engines meet
    task automatic traffic_both(bit two_bits, bit code);
      int bank = int'(env.cref.active());
      int index = int'(env.rng.below(2));
      int chunk;
      int bits[$];

      clear_ecc();
      esb.phase_errors = 0;
      env.wait_cycles(8);
      pick_bits(two_bits, code, chunk, bits);
      for (int e = 0; e < ENGINES; e++) flip(bank, MIDDLE_STEP, e, index, bits, two_bits, code);
      env.wait_cycles(FLIP_CYCLES);
      expect_reg(REG_ECC_LOG, esb.log_value, "both engines: ECC_LOG");
      for (int e = 0; e < ENGINES; e++) flip(bank, MIDDLE_STEP, e, index, bits, two_bits, code);
      env.wait_cycles(SETTLE_CYCLES);
      expect_ecc_counters("both engines");
    endtask

    task automatic test_traffic(bit two_bits, bit code);
      int steps[3] = '{0, MIDDLE_STEP, STEP_COUNT - 1};
      env.cycle_limit = 400_000;
      nwl_model_ecc_clear();
      start_program();
      run_traffic(LINE_SIZE, LINE_SIZE);
      env.wait_cycles(START_CYCLES);
      foreach (steps[i])
        for (int e = 0; e < ENGINES; e++) traffic_phase(steps[i], e, two_bits, code);
      traffic_both(two_bits, code);
      clear_ecc();
      stop_traffic();
      line_rate_check(156.25 / real'(LINE_SIZE + FRAME_OVERHEAD));
      if (two_bits && esb.ecc_results == 0) nwl_log::error("no result carried ECC");
      if (!two_bits && esb.ecc_results != 0)
        nwl_log::error($sformatf("%0d results carried ECC after single flips", esb.ecc_results));
      $display("METRIC test=%s flips=%0d corr_reads=%0d uncorr_reads=%0d ecc_results=%0d", name,
               flips, esb.corr_reads, esb.uncorr_reads, esb.ecc_results);
      finish();
    endtask

    // =========================================================================
    // CMD reads of the shadow bank
    // =========================================================================
    task automatic cmd_read_case(int step, int engine, bit two_bits, bit code);
      int                   bank = int'(env.cref.shadow());
      int                   index = int'(env.rng.below(UC_DEPTH));
      int unsigned          key = (index << 8) | (step << 4);
      int                   chunk;
      int                   bits[$];
      int                   model_chunk;
      int                   state;
      bit [UC_BITS-1:0]     model_data;
      bit [31:0]            value;
      bit                   error_seen = (engine == 0);
      nwl_apb_req           req = new();
      string what = $sformatf("CMD read of step %0d index %0d, engine %0d %0s %0s", step, index,
                              engine, two_bits ? "double" : "single", code ? "code" : "data");

      clear_ecc();
      pick_bits(two_bits, code, chunk, bits);
      flip(bank, step, engine, index, bits, two_bits, code);
      state = nwl_model_ecc_word(bank, step, 0, index, EDGE_LAST, model_chunk, model_data);

      req.write = 1;
      req.addr = REG_CMD;
      req.wdata = key | (bank[0] ? CMD_BANK : 0);
      req.strb = 4'hF;
      req.ecc_err = (state == 2);
      apb.access(req);
      if (req.slverr != (error_seen && two_bits))
        nwl_log::error($sformatf("%s: PSLVERR %0d", what, req.slverr));
      for (int w = 0; w < TBL_DATA_WORDS; w++) begin
        read_reg(REG_DATA0 + 12'(4 * w), value);
        if (value != model_data[w*32+:32])
          nwl_log::error($sformatf("%s: DATA%0d %08h, expected %08h", what, w, value,
                                   model_data[w*32+:32]));
        if (!(error_seen && two_bits) && value != bank_image[bank][key][w*32+:32])
          nwl_log::error($sformatf("%s: DATA%0d %08h, written %08h", what, w, value,
                                   bank_image[bank][key][w*32+:32]));
      end
      if (!error_seen) begin
        expect_ecc_irq(0, what);
        expect_reg(REG_ECC_LOG, 0, {what, ": ECC_LOG"});
      end else begin
        expect_ecc_irq(two_bits ? IRQ_ECC_UNCORR : IRQ_ECC_CORR, what);
        expect_reg(REG_ECC_LOG, log_word(two_bits, 1, 0, bank, step, index, chunk),
                   {what, ": ECC_LOG"});
        if (model_chunk != chunk || state != (two_bits ? 2 : 1))
          nwl_log::error($sformatf("%s: model decodes class %0d chunk %0d", what, state,
                                   model_chunk));
      end
      flip(bank, step, engine, index, bits, two_bits, code);
      clear_ecc();
    endtask

    task automatic test_cmd_read();
      int steps[3] = '{0, MIDDLE_STEP, STEP_COUNT - 1};
      env.cycle_limit = 400_000;
      nwl_model_ecc_clear();
      start_program();
      wait_done();
      load_bank(program_path, int'(env.cref.shadow()));
      foreach (steps[i])
        for (int kind = 0; kind < 4; kind++) cmd_read_case(steps[i], 0, kind[1], kind[0]);
      cmd_read_case(MIDDLE_STEP, 1, 1, 0);
      cmd_read_case(MIDDLE_STEP, 1, 0, 1);
      finish();
    endtask

    // =========================================================================
    // Check of a shadow bank with flips, then traffic on a corrected word
    // =========================================================================
    task automatic test_check();
      bit [31:0] status;
      bit [31:0] crc;
      bit [31:0] clean_crc;
      int        bank;
      int        index = int'(env.rng.below(2));
      int        chunk;
      int        bits[$];
      int        first[$];

      env.cycle_limit = 400_000;
      nwl_model_ecc_clear();
      start_program();
      wait_done();
      bank = int'(env.cref.shadow());
      load_bank(program_path, bank);
      clean_crc = nwl_model_crc(bank);

      // Single flip: the check passes with the clean CRC
      clear_ecc();
      pick_bits(1, 0, chunk, bits);
      first.push_back(bits[0]);
      flip(bank, MIDDLE_STEP, 0, index, first, 0, 0);
      run_check(status, crc);
      if (!status[2] || crc != clean_crc)
        nwl_log::error($sformatf("single flip: CHECK_STATUS %08h CHECK_CRC %08h, clean CRC %08h",
                                 status, crc, clean_crc));
      expect_ecc_irq(IRQ_ECC_CORR, "check with a single flip");
      expect_reg(REG_ECC_LOG, log_word(0, 1, 0, bank, MIDDLE_STEP, index, chunk),
                 "check with a single flip: ECC_LOG");

      // Double flip: rule 8 at the word, CRC over the stored data bits
      clear_ecc();
      bits.delete(0);
      flip(bank, MIDDLE_STEP, 0, index, bits, 1, 0);
      run_check(status, crc);
      if (status[2] || int'(status[7:4]) != RULE_ECC || int'(status[11:8]) != MIDDLE_STEP ||
          int'(status[16:12]) != index || crc == clean_crc)
        nwl_log::error($sformatf("double flip: CHECK_STATUS %08h CHECK_CRC %08h", status, crc));
      expect_ecc_irq(IRQ_ECC_UNCORR, "check with a double flip");
      expect_reg(REG_ECC_LOG, log_word(1, 1, 0, bank, MIDDLE_STEP, index, chunk),
                 "check with a double flip: ECC_LOG");
      arm(CACT_COMMIT, crc);
      strobe();
      expect_commit(0, REASON_CHECK_FAILED);
      clear_ecc();

      // Back to one flip, committed: engine 0 reads a corrected word
      flip(bank, MIDDLE_STEP, 0, index, bits, 0, 0);
      run_check(status, crc);
      if (!status[2] || crc != clean_crc)
        nwl_log::error($sformatf("single flip again: CHECK_STATUS %08h", status));
      arm(CACT_COMMIT, nwl_model_crc(bank));
      strobe();
      expect_commit(1, REASON_NONE);
      clear_ecc();
      run_traffic(LINE_SIZE, LINE_SIZE);
      env.wait_cycles(TRAFFIC_CYCLES);
      stop_traffic();
      if (esb.corr_reads == 0) nwl_log::error("no packet read the corrected word");
      expect_ecc_irq(IRQ_ECC_CORR, "traffic on a corrected word");
      $display("METRIC test=%s flips=%0d corr_reads=%0d uncorr_reads=%0d", name, flips,
               esb.corr_reads, esb.uncorr_reads);
      finish();
    endtask
  endclass

endpackage
