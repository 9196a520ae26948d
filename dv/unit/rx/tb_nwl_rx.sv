// =============================================================================
// tb_nwl_rx.sv : Receive block unit testbench
// =============================================================================

module tb_nwl_rx;
  import nwl_pkg::*;
  import nwl_tb_unit_pkg::*;

  // ===========================================================================
  // Test constants
  // ===========================================================================
  localparam int CLOCK_HALF_PS = 1563;
  localparam int READ_LANES = 2;
  localparam int CONTRACT_BURST = 16;
  localparam int CONTRACT_RATE = 2;
  localparam int MIN_PACKET = 64;
  localparam int MAX_PACKET = 1518;
  localparam int DRAIN_BEATS = 48;
  localparam int GAP_MAX = (1 << GAP_BITS) - 1;
  // Bus beat to o_win for a window done in its start beat and not queued:
  // input register, two capture cycles, FIFO
  localparam int WIN_LATENCY = 4;

  // ===========================================================================
  // Records
  // ===========================================================================
  typedef struct {
    bit                  valid;
    bit                  start;
    bit                  last;
    bit [EMPTY_BITS-1:0] empty;
    bit                  error;
    bit [PORT_BITS-1:0]  port;
    bit [SEG_BITS-1:0]   data;
  } seg_t;

  typedef struct {seg_t seg[SEG_COUNT];} beat_t;

  typedef struct {
    bit [SEQ_BITS-1:0]   seq;
    bit [PORT_BITS-1:0]  port;
    bit [EPOCH_BITS-1:0] epoch;
    bit                  prog_ok;
    int                  len;
    bit                  long_pkt;
    bit                  rx_error;
    bit [WIN_BITS-1:0]   data;
    bit [GAP_BITS-1:0]   gap;
    longint              start_cycle;
    longint              done_cycle;
    longint              due;
  } exp_win_t;

  // ===========================================================================
  // Random helpers
  // ===========================================================================
  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic bit [SEG_BITS-1:0] rand_seg_data();
    return SEG_BITS'(random_words(SEG_BITS / 32));
  endfunction

  function automatic seg_t idle_seg();
    seg_t seg;
    seg.valid = 1'b0;
    seg.start = 1'($urandom);
    seg.last  = 1'($urandom);
    seg.empty = EMPTY_BITS'($urandom);
    seg.error = 1'($urandom);
    seg.port  = PORT_BITS'($urandom);
    seg.data  = rand_seg_data();
    return seg;
  endfunction

  function automatic beat_t idle_beat();
    beat_t beat;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      beat.seg[seg] = idle_seg();
    end
    return beat;
  endfunction

  // ===========================================================================
  // Traffic generator
  // ===========================================================================
  class traffic_gen;
    // Knobs
    int     size_min           = MIN_PACKET;
    int     size_max           = MIN_PACKET;
    int     tiny_pct           = 0;
    bit     pace               = 1'b1;
    int     idle_pct           = 0;
    int     inner_idle_pct     = 0;
    int     stall_pct          = 0;
    int     error_pct          = 0;
    int     cut_pct            = 0;
    int     orphan_pct         = 0;
    bit     hold               = 1'b0;
    int     lead_idle          = 0;

    // Packet in progress
    seg_t   pkt_q         [$];
    bit     pkt_open           = 1'b0;
    bit     pkt_cut            = 1'b0;
    int     pkt_sent           = 0;
    longint pkt_start_beat     = 0;
    bit     force_start        = 1'b0;
    int     stall_left         = 0;

    // Contract pacing, at most 2n + 16 starts in n beats
    longint beat_count         = 0;
    longint pace_level         = 0;
    longint pace_min           = 0;

    function void set_contract(input int low, input int high);
      size_min       = low;
      size_max       = high;
      tiny_pct       = 0;
      pace           = 1'b1;
      idle_pct       = 0;
      inner_idle_pct = 0;
      stall_pct      = 0;
      error_pct      = 0;
      cut_pct        = 0;
      orphan_pct     = 0;
      hold           = 1'b0;
    endfunction

    function void restart();
      pkt_q.delete();
      pkt_open    = 1'b0;
      pkt_cut     = 1'b0;
      force_start = 1'b0;
      stall_left  = 0;
      pace_level  = 0;
      pace_min    = 0;
    endfunction

    function bit busy();
      return pkt_open || (stall_left != 0);
    endfunction

    function int draw_size();
      if (chance(tiny_pct)) begin
        return rand_range(1, MIN_PACKET - 1);
      end
      return rand_range(size_min, size_max);
    endfunction

    // Cut packets lose their end, so the next start lands inside them
    function void build_packet(input int size, input bit cut);
      int                 seg_total;
      int                 seg_sent;
      bit [PORT_BITS-1:0] port;
      seg_total = (size + SEG_BYTES - 1) / SEG_BYTES;
      seg_sent  = cut ? rand_range(1, seg_total) : seg_total;
      port      = PORT_BITS'($urandom);
      pkt_q.delete();
      for (int index = 0; index < seg_sent; index++) begin
        seg_t seg;
        seg.valid = 1'b1;
        seg.start = (index == 0);
        seg.last  = (index == seg_total - 1) && !cut;
        seg.empty = seg.last ? EMPTY_BITS'(seg_total * SEG_BYTES - size) : EMPTY_BITS'($urandom);
        seg.error = chance(error_pct);
        seg.port  = (index == 0) ? port : PORT_BITS'($urandom);
        seg.data  = rand_seg_data();
        pkt_q.push_back(seg);
      end
      pkt_cut = cut;
    endfunction

    function seg_t take_segment();
      seg_t seg;
      seg = pkt_q.pop_front();
      pkt_sent++;
      if (pkt_q.size() == 0) begin
        pkt_open = 1'b0;
        if (pkt_cut) begin
          force_start = 1'b1;
        end
      end
      return seg;
    endfunction

    function beat_t next_beat();
      beat_t beat;
      int    starts;
      int    allowed;
      starts = 0;
      if (pace) begin
        allowed = int'(CONTRACT_BURST + pace_min - pace_level + CONTRACT_RATE);
        if (allowed > MAX_STARTS) begin
          allowed = MAX_STARTS;
        end
      end else begin
        allowed = SEG_COUNT;
      end

      for (int slot = 0; slot < SEG_COUNT; slot++) begin
        bit in_window;
        beat.seg[slot] = idle_seg();
        if (stall_left > 0) begin
          stall_left--;
          continue;
        end

        // Packet in progress
        if (pkt_open) begin
          in_window = (pkt_sent < WIN_SEGS);
          if (in_window && chance(stall_pct)) begin
            stall_left = rand_range((WAIT_LIMIT - 1) * SEG_COUNT, (WAIT_LIMIT + 1) * SEG_COUNT);
            continue;
          end
          if (chance(
                  inner_idle_pct
              ) && (!pace || !in_window || (beat_count < pkt_start_beat + WAIT_LIMIT))) begin
            continue;
          end
          beat.seg[slot] = take_segment();
          continue;
        end

        if (lead_idle > 0) begin
          lead_idle--;
          continue;
        end

        // New packet
        if (!hold && (starts < allowed) && (force_start || !chance(idle_pct))) begin
          build_packet(draw_size(), chance(cut_pct));
          force_start = 1'b0;
          starts++;
          pkt_open       = 1'b1;
          pkt_sent       = 0;
          pkt_start_beat = beat_count;
          beat.seg[slot] = take_segment();
          continue;
        end

        // Orphan outside any packet
        if (!force_start && chance(orphan_pct)) begin
          beat.seg[slot].valid = 1'b1;
          beat.seg[slot].start = 1'b0;
        end
      end

      pace_level = pace_level + starts - CONTRACT_RATE;
      if (pace_level < pace_min) begin
        pace_min = pace_level;
      end
      beat_count++;
      return beat;
    endfunction
  endclass

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Packets are rebuilt one segment at a time in bus order. The window FIFO is
  // a 32-entry queue that issues up to two windows a cycle, and a window
  // written in a cycle can use a slot freed by an issue in the same cycle.
  class rx_model;
    // Open packet
    bit                          open;
    bit                          capture;
    bit                          done;
    int                          segs;
    bit                          seg_error;
    byte unsigned                bytes             [         $];
    exp_win_t                    cur;

    bit           [SEQ_BITS-1:0] next_seq;
    bit           [SEQ_BITS-1:0] last_kept;
    exp_win_t                    fifo_q            [         $];
    exp_win_t                    issue_q           [         $];
    longint                      drop_bank         [BANK_COUNT];

    // Event totals
    longint                      starts;
    longint                      start_drop;
    longint                      fifo_drop;
    longint                      open_start;
    longint                      timeout;
    longint                      orphan;

    // Coverage
    longint                      surplus_seen;
    longint                      cut_seen;
    longint                      long_seen;
    longint                      eight_start_beats;
    longint                      multi_open_beats;
    longint                      edge_wait_seen;
    int                          fifo_peak;

    function new();
      reset();
    endfunction

    function void reset();
      open    = 1'b0;
      capture = 1'b0;
      done    = 1'b0;
      bytes.delete();
      next_seq  = '0;
      last_kept = '1;
      fifo_q.delete();
      issue_q.delete();
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        drop_bank[bank] = 0;
      end
      starts     = 0;
      start_drop = 0;
      fifo_drop  = 0;
      open_start = 0;
      timeout    = 0;
      orphan     = 0;
    endfunction

    function void finish(input bit cut, input bit long_pkt, input longint cycle,
                         ref exp_win_t done_q[$]);
      exp_win_t win;
      win          = cur;
      win.len      = bytes.size();
      win.long_pkt = long_pkt;
      win.rx_error = seg_error | cut;
      win.data     = '0;
      for (int index = 0; index < bytes.size(); index++) begin
        win.data[index*8+:8] = bytes[index];
      end
      win.done_cycle = cycle;
      if (cut) begin
        cut_seen++;
      end
      if (long_pkt) begin
        long_seen++;
      end
      if (!cut && (cycle - cur.start_cycle == WAIT_LIMIT)) begin
        edge_wait_seen++;
      end
      done_q.push_back(win);
      done = 1'b1;
    endfunction

    // Windows issued by the FIFO in this step go to issue_q
    function void step(input beat_t beat, input longint cycle, input bit [EPOCH_BITS-1:0] epoch,
                       input bit prog_ok);
      exp_win_t done_q           [$];
      int       beat_starts;
      int       beat_open_starts;
      int       room;
      int       issue;
      beat_starts      = 0;
      beat_open_starts = 0;

      for (int slot = 0; slot < SEG_COUNT; slot++) begin
        seg_t seg;
        seg = beat.seg[slot];
        if (!seg.valid) begin
          continue;
        end
        if (seg.start) begin
          starts++;
          beat_starts++;
          if (open) begin
            open_start++;
            beat_open_starts++;
            if (capture && !done) begin
              finish(1'b1, 1'b0, cycle, done_q);
            end
          end
          open = 1'b1;
          cur.seq = next_seq;
          next_seq++;
          if (beat_starts > MAX_STARTS) begin
            start_drop++;
            capture = 1'b0;
          end else begin
            capture   = 1'b1;
            done      = 1'b0;
            segs      = 0;
            seg_error = 1'b0;
            bytes.delete();
            cur.port        = seg.port;
            cur.epoch       = epoch;
            cur.prog_ok     = prog_ok;
            cur.start_cycle = cycle;
          end
        end else if (!open) begin
          orphan++;
          continue;
        end

        if (capture && !done) begin
          int count;
          count = seg.last ? SEG_BYTES - int'(seg.empty) : SEG_BYTES;
          for (int index = 0; index < count; index++) begin
            bytes.push_back(seg.data[index*8+:8]);
          end
          seg_error = seg_error | seg.error;
          segs++;
          if (seg.last) begin
            finish(1'b0, 1'b0, cycle, done_q);
          end else if (segs == WIN_SEGS) begin
            finish(1'b0, 1'b1, cycle, done_q);
          end
        end
        if (seg.last) begin
          open = 1'b0;
        end
      end

      // Window time-out
      if (open && capture && !done && (cycle - cur.start_cycle >= WAIT_LIMIT)) begin
        timeout++;
        finish(1'b1, 1'b0, cycle, done_q);
      end

      if (beat_starts == SEG_COUNT) begin
        eight_start_beats++;
      end
      if (beat_open_starts > 1) begin
        multi_open_beats++;
      end

      // Window FIFO issue
      issue = (fifo_q.size() < READ_LANES) ? fifo_q.size() : READ_LANES;
      for (int lane = 0; lane < issue; lane++) begin
        exp_win_t win;
        win     = fifo_q.pop_front();
        win.due = cycle + WIN_LATENCY - 1;
        issue_q.push_back(win);
      end

      // At most four windows a beat, then the FIFO room
      room = WFIFO_DEPTH - fifo_q.size();
      for (int index = 0; index < done_q.size(); index++) begin
        exp_win_t win;
        bit [SEQ_BITS-1:0] step_size;
        win = done_q[index];
        if (index >= MAX_STARTS) begin
          start_drop++;
          surplus_seen++;
          drop_bank[win.epoch[0]]++;
        end else if (room == 0) begin
          fifo_drop++;
          drop_bank[win.epoch[0]]++;
        end else begin
          step_size = win.seq - last_kept - 1;
          win.gap   = (step_size > GAP_MAX) ? GAP_BITS'(GAP_MAX) : GAP_BITS'(step_size);
          last_kept = win.seq;
          fifo_q.push_back(win);
          room--;
        end
      end
      if (fifo_q.size() > fifo_peak) begin
        fifo_peak = fifo_q.size();
      end
    endfunction
  endclass

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                         clk;
  logic                                         rst_n;
  logic        [ SEG_COUNT-1:0]                 seg_valid;
  logic        [ SEG_COUNT-1:0]                 seg_start;
  logic        [ SEG_COUNT-1:0]                 seg_end;
  logic        [ SEG_COUNT-1:0][EMPTY_BITS-1:0] seg_empty;
  logic        [ SEG_COUNT-1:0]                 seg_error;
  logic        [ SEG_COUNT-1:0][ PORT_BITS-1:0] seg_port;
  logic        [ SEG_COUNT-1:0][  SEG_BITS-1:0] seg_data;
  logic        [EPOCH_BITS-1:0]                 epoch;
  logic                                         prog_ok;
  logic        [           1:0]                 win_valid;
  nwl_win_t    [           1:0]                 win;
  logic        [BANK_COUNT-1:0][           2:0] inflight_inc;
  logic        [BANK_COUNT-1:0][           2:0] inflight_dec;
  nwl_rx_evt_t                                  evt;
  logic        [  SEQ_BITS-1:0]                 next_seq;

  nwl_rx u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_seg_valid   (seg_valid),
      .i_seg_start   (seg_start),
      .i_seg_end     (seg_end),
      .i_seg_empty   (seg_empty),
      .i_seg_error   (seg_error),
      .i_seg_port    (seg_port),
      .i_seg_data    (seg_data),
      .i_epoch       (epoch),
      .i_prog_ok     (prog_ok),
      .o_win_valid   (win_valid),
      .o_win         (win),
      .o_inflight_inc(inflight_inc),
      .o_inflight_dec(inflight_dec),
      .o_evt         (evt),
      .o_next_seq    (next_seq)
  );

  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF_PS clk = ~clk;
  end

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================
  traffic_gen                  gen;
  rx_model                     model;
  exp_win_t                    expect_q         [         $];

  longint                      cycle;
  beat_t                       prev_beat;
  bit         [EPOCH_BITS-1:0] prev_epoch;
  bit                          prev_prog_ok;
  bit                          prev_reset;
  int                          errors;
  int                          error_prints;
  string                       phase;

  // Totals seen at the ports since the last reset
  longint                      rtl_starts;
  longint                      rtl_start_drop;
  longint                      rtl_fifo_drop;
  longint                      rtl_open_start;
  longint                      rtl_timeout;
  longint                      rtl_orphan;
  longint                      rtl_inc          [BANK_COUNT];
  longint                      rtl_dec          [BANK_COUNT];
  longint                      delivered        [BANK_COUNT];

  // Figures
  longint                      windows_checked;
  longint                      checkpoints;
  int                          latency_same_min;
  int                          latency_same_max;
  int                          latency_next_min;
  int                          latency_next_max;
  int                          latency_late;

  // Contract monitor on the driven bus
  bit                          contract_only;
  longint                      bus_level;
  longint                      bus_min;
  longint                      bus_breaks;

  function automatic void fail(input string message);
    errors++;
    if (error_prints < 40) begin
      $display("ERROR [%0s] cycle %0d: %0s", phase, cycle, message);
      error_prints++;
    end
  endfunction

  function automatic void clear_port_totals();
    rtl_starts     = 0;
    rtl_start_drop = 0;
    rtl_fifo_drop  = 0;
    rtl_open_start = 0;
    rtl_timeout    = 0;
    rtl_orphan     = 0;
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      rtl_inc[bank]   = 0;
      rtl_dec[bank]   = 0;
      delivered[bank] = 0;
    end
  endfunction

  // ===========================================================================
  // Output check, one cycle
  // ===========================================================================
  function automatic void check_window(input int lane, input nwl_win_t got, input exp_win_t want);
    string tag;
    tag = $sformatf("lane %0d seq %0d", lane, want.seq);
    if (got.seq != want.seq) begin
      fail($sformatf("%0s: seq %0d", tag, got.seq));
      return;
    end
    if (got.port != want.port)
      fail($sformatf("%0s: port %0d, expected %0d", tag, got.port, want.port));
    if (got.epoch != want.epoch)
      fail($sformatf("%0s: epoch %0d, expected %0d", tag, got.epoch, want.epoch));
    if (got.prog_ok != want.prog_ok) fail($sformatf("%0s: prog_ok %0b", tag, got.prog_ok));
    if (int'(got.len) != want.len)
      fail($sformatf("%0s: len %0d, expected %0d", tag, got.len, want.len));
    if (got.long_pkt != want.long_pkt) fail($sformatf("%0s: long %0b", tag, got.long_pkt));
    if (got.rx_error != want.rx_error) fail($sformatf("%0s: rx_error %0b", tag, got.rx_error));
    if (got.gap != want.gap) fail($sformatf("%0s: gap %0d, expected %0d", tag, got.gap, want.gap));
    if (got.data != want.data) begin
      for (int index = 0; index < WIN_BYTES; index++) begin
        if (got.data[index*8+:8] != want.data[index*8+:8]) begin
          fail($sformatf(
               "%0s: data byte %0d is %02x, expected %02x",
               tag,
               index,
               got.data[index*8+:8],
               want.data[index*8+:8]
               ));
          break;
        end
      end
    end
    if (cycle > want.due) begin
      fail($sformatf("%0s: arrived in cycle %0d, due by %0d", tag, cycle, want.due));
    end
  endfunction

  function automatic void record_latency(input exp_win_t want);
    int latency;
    latency = int'(cycle - want.start_cycle);
    if (want.due != want.done_cycle + WIN_LATENCY) begin
      latency_late++;
    end else if (want.done_cycle == want.start_cycle) begin
      if (latency < latency_same_min) latency_same_min = latency;
      if (latency > latency_same_max) latency_same_max = latency;
    end else if (want.done_cycle == want.start_cycle + 1) begin
      if (latency < latency_next_min) latency_next_min = latency;
      if (latency > latency_next_max) latency_next_max = latency;
    end
  endfunction

  function automatic void check_outputs();
    if (win_valid[1] && !win_valid[0]) begin
      fail("o_win_valid[1] without o_win_valid[0]");
    end
    for (int lane = 0; lane < READ_LANES; lane++) begin
      if (win_valid[lane]) begin
        exp_win_t want;
        if (expect_q.size() == 0) begin
          fail($sformatf("unexpected window seq %0d on lane %0d", win[lane].seq, lane));
          continue;
        end
        want = expect_q.pop_front();
        check_window(lane, win[lane], want);
        record_latency(want);
        delivered[win[lane].epoch[0]]++;
        windows_checked++;
      end
    end

    rtl_starts += longint'(evt.starts);
    rtl_start_drop += longint'(evt.start_drop);
    rtl_fifo_drop += longint'(evt.fifo_drop);
    rtl_open_start += longint'(evt.open_start);
    rtl_timeout += longint'(evt.wait_timeout);
    rtl_orphan += longint'(evt.orphan);
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      rtl_inc[bank] += longint'(inflight_inc[bank]);
      rtl_dec[bank] += longint'(inflight_dec[bank]);
      if (rtl_inc[bank] - rtl_dec[bank] - delivered[bank] < 0) begin
        fail($sformatf("bank %0d in-flight count below zero", bank));
      end
    end

    if ((expect_q.size() != 0) && (expect_q[0].due <= cycle)) begin
      fail($sformatf("window seq %0d missing, due by cycle %0d", expect_q[0].seq, expect_q[0].due));
      void'(expect_q.pop_front());
    end
  endfunction

  function automatic void check_reset_outputs();
    if (win_valid != '0) fail("o_win_valid set after reset");
    if (evt != '0) fail("o_evt not zero after reset");
    if ((inflight_inc != '0) || (inflight_dec != '0)) fail("in-flight strobes after reset");
    if (next_seq != '0) fail("o_next_seq not zero after reset");
  endfunction

  // ===========================================================================
  // Contract monitor
  // ===========================================================================
  function automatic void watch_contract(input beat_t beat);
    int beat_starts;
    beat_starts = 0;
    for (int slot = 0; slot < SEG_COUNT; slot++) begin
      if (beat.seg[slot].valid && beat.seg[slot].start) begin
        beat_starts++;
      end
    end
    bus_level = bus_level + beat_starts - CONTRACT_RATE;
    if (bus_level - bus_min > CONTRACT_BURST) begin
      bus_breaks++;
    end
    if (bus_level < bus_min) begin
      bus_min = bus_level;
    end
  endfunction

  // ===========================================================================
  // One clock cycle
  // ===========================================================================
  // The stimulus thread sets drive_beat after a rising edge, and the beat is
  // applied and the outputs checked at the next falling edge
  beat_t drive_beat;
  bit    drive_reset;

  function automatic void cycle_work(input bit reset, input beat_t beat);
    cycle++;

    // Outputs of this cycle
    if (prev_reset) begin
      check_reset_outputs();
      expect_q.delete();
      clear_port_totals();
    end else begin
      check_outputs();
    end

    // Inputs of this cycle
    rst_n = !reset;
    for (int slot = 0; slot < SEG_COUNT; slot++) begin
      seg_valid[slot] = beat.seg[slot].valid;
      seg_start[slot] = beat.seg[slot].start;
      seg_end[slot]   = beat.seg[slot].last;
      seg_empty[slot] = beat.seg[slot].empty;
      seg_error[slot] = beat.seg[slot].error;
      seg_port[slot]  = beat.seg[slot].port;
      seg_data[slot]  = beat.seg[slot].data;
    end
    if (chance(3)) begin
      epoch = EPOCH_BITS'($urandom);
    end
    if (chance(3)) begin
      prog_ok = 1'($urandom);
    end

    // Model of the previous beat, stamped with the epoch and prog_ok driven
    // with it
    if (prev_reset) begin
      model.reset();
    end else begin
      model.step(prev_beat, cycle - 1, prev_epoch, prev_prog_ok);
      watch_contract(prev_beat);
      while (model.issue_q.size() != 0) begin
        expect_q.push_back(model.issue_q.pop_front());
      end
    end
    prev_beat    = beat;
    prev_epoch   = epoch;
    prev_prog_ok = prog_ok;
    prev_reset   = reset;
  endfunction

  always @(negedge clk) begin
    if (model != null) begin
      cycle_work(drive_reset, drive_beat);
    end
  end

  task automatic run_cycle(input bit reset, input beat_t beat);
    @(posedge clk);
    drive_reset = reset;
    drive_beat  = beat;
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic run_beats(input int beats);
    for (int index = 0; index < beats; index++) begin
      run_cycle(1'b0, gen.next_beat());
    end
  endtask

  function automatic void compare_totals();
    checkpoints++;
    if (expect_q.size() != 0) fail($sformatf("%0d windows never issued", expect_q.size()));
    if (model.fifo_q.size() != 0) fail("model FIFO not drained");
    if (next_seq != model.next_seq) begin
      fail($sformatf("o_next_seq %0d, expected %0d", next_seq, model.next_seq));
    end
    if (rtl_starts != model.starts) begin
      fail($sformatf("starts %0d, expected %0d", rtl_starts, model.starts));
    end
    if (rtl_start_drop != model.start_drop) begin
      fail($sformatf("start_drop %0d, expected %0d", rtl_start_drop, model.start_drop));
    end
    if (rtl_fifo_drop != model.fifo_drop) begin
      fail($sformatf("fifo_drop %0d, expected %0d", rtl_fifo_drop, model.fifo_drop));
    end
    if (rtl_open_start != model.open_start) begin
      fail($sformatf("open_start %0d, expected %0d", rtl_open_start, model.open_start));
    end
    if (rtl_timeout != model.timeout) begin
      fail($sformatf("wait_timeout %0d, expected %0d", rtl_timeout, model.timeout));
    end
    if (rtl_orphan != model.orphan) begin
      fail($sformatf("orphan %0d, expected %0d", rtl_orphan, model.orphan));
    end
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      if (rtl_inc[bank] - rtl_dec[bank] != delivered[bank]) begin
        fail($sformatf(
             "bank %0d: inc %0d - dec %0d != %0d windows issued",
             bank,
             rtl_inc[bank],
             rtl_dec[bank],
             delivered[bank]
             ));
      end
      if (rtl_dec[bank] != model.drop_bank[bank]) begin
        fail($sformatf("bank %0d: dec %0d, expected %0d", bank, rtl_dec[bank], model.drop_bank[bank]
             ));
      end
    end
  endfunction

  // Finish the packet in progress, let every window out, then compare totals
  task automatic drain();
    gen.hold = 1'b1;
    while (gen.busy()) begin
      run_cycle(1'b0, gen.next_beat());
    end
    for (int index = 0; index < DRAIN_BEATS; index++) begin
      run_cycle(1'b0, idle_beat());
    end
    gen.hold = 1'b0;
    compare_totals();
  endtask

  task automatic pulse_reset(input int cycles);
    for (int index = 0; index < cycles; index++) begin
      beat_t beat;
      beat = idle_beat();
      for (int slot = 0; slot < SEG_COUNT; slot++) begin
        beat.seg[slot].valid = 1'($urandom);
      end
      run_cycle(1'b1, beat);
    end
    bus_level = 0;
    bus_min   = 0;
  endtask

  // Directed beat from a pattern: S start, E end, B start and end, C
  // continuation, . idle
  function automatic beat_t pattern_beat(input string pattern);
    beat_t beat;
    beat = idle_beat();
    for (int slot = 0; slot < SEG_COUNT; slot++) begin
      byte code;
      code = pattern[slot];
      if (code != ".") begin
        beat.seg[slot].valid = 1'b1;
        beat.seg[slot].start = (code == "S") || (code == "B");
        beat.seg[slot].last  = (code == "E") || (code == "B");
        beat.seg[slot].error = 1'b0;
      end
    end
    return beat;
  endfunction

  task automatic run_pattern(input string pattern);
    run_cycle(1'b0, pattern_beat(pattern));
  endtask

  // ===========================================================================
  // Contract phases
  // ===========================================================================
  task automatic phase_aligned_64();
    phase = "aligned 64-byte bursts";
    for (int align = 0; align < SEG_COUNT; align++) begin
      gen.set_contract(64, 64);
      gen.lead_idle = align;
      run_beats(12);
      drain();
    end
    phase = "64-byte full contract rate";
    gen.set_contract(64, 64);
    run_beats(5000);
    drain();
  endtask

  task automatic phase_65_worst();
    phase = "65-byte worst alignment";
    for (int align = 5; align < SEG_COUNT; align++) begin
      gen.set_contract(65, 65);
      gen.lead_idle = align;
      run_beats(2000);
      drain();
    end
  endtask

  task automatic phase_random_sizes();
    phase = "random sizes";
    gen.set_contract(MIN_PACKET, MAX_PACKET);
    gen.idle_pct       = 30;
    gen.inner_idle_pct = 8;
    gen.error_pct      = 3;
    run_beats(15000);
    drain();

    phase = "short random sizes at full rate";
    gen.set_contract(MIN_PACKET, 200);
    gen.inner_idle_pct = 6;
    gen.error_pct      = 2;
    run_beats(10000);
    drain();
  endtask

  // ===========================================================================
  // Contract-break phases
  // ===========================================================================
  task automatic phase_stalls();
    phase = "window stalls";
    gen.set_contract(MIN_PACKET, 400);
    gen.idle_pct       = 20;
    gen.inner_idle_pct = 10;
    gen.stall_pct      = 3;
    gen.error_pct      = 3;
    run_beats(8000);
    drain();
  endtask

  task automatic phase_tiny();
    phase = "short packets";
    gen.set_contract(MIN_PACKET, 160);
    gen.pace      = 1'b0;
    gen.tiny_pct  = 70;
    gen.idle_pct  = 35;
    gen.error_pct = 2;
    run_beats(6000);
    drain();
  endtask

  task automatic phase_cut_orphan();
    phase = "cut packets and orphans";
    gen.set_contract(MIN_PACKET, 300);
    gen.tiny_pct       = 15;
    gen.cut_pct        = 20;
    gen.orphan_pct     = 8;
    gen.idle_pct       = 30;
    gen.inner_idle_pct = 5;
    run_beats(8000);
    drain();
  endtask

  task automatic phase_directed();
    phase = "surplus window";
    // Pending window from segment 6 ends in segment 0, then four more windows
    run_pattern("......SC");
    run_pattern("EBSESESB");
    drain();
    // Pending window cut by a start, then four more windows
    run_pattern("......SC");
    run_pattern("SESESESE");
    drain();

    phase = "eight starts";
    run_pattern("BBBBBBBB");
    run_pattern("SSSSSSSS");
    run_pattern("SSSSSSSS");
    run_pattern("E.......");
    drain();

    phase = "window wait limit";
    // Done at the end of the fourth beat after the start beat
    run_pattern(".......S");
    run_pattern("........");
    run_pattern("C.......");
    run_pattern("........");
    run_pattern("C......E");
    drain();
    // One beat later it times out and the rest is ignored
    run_pattern(".......S");
    run_pattern("........");
    run_pattern("........");
    run_pattern("........");
    run_pattern("........");
    run_pattern("C......E");
    run_pattern("C.......");
    drain();

    phase = "orphans after reset";
    run_pattern("......SC");
    pulse_reset(2);
    run_pattern("CCCE..B.");
    drain();
  endtask

  task automatic phase_overflow();
    phase = "window FIFO overflow";
    gen.set_contract(64, 64);
    gen.pace = 1'b0;
    run_beats(200);
    drain();
  endtask

  task automatic phase_reset();
    phase = "reset after idle";
    gen.set_contract(MIN_PACKET, 600);
    gen.idle_pct       = 10;
    gen.inner_idle_pct = 5;
    gen.tiny_pct       = 5;
    run_beats(600);
    // The bus pauses inside an open packet so every event is out before reset
    for (int index = 0; index < DRAIN_BEATS; index++) begin
      run_cycle(1'b0, idle_beat());
    end
    compare_totals();
    pulse_reset(3);
    run_beats(600);
    drain();

    // Totals before each of these resets are lost in the pipeline and are
    // not compared, the windows are
    phase = "reset in traffic";
    for (int pulse = 0; pulse < 6; pulse++) begin
      run_beats(rand_range(50, 400));
      pulse_reset(rand_range(1, 3));
    end
    run_beats(400);
    drain();
  endtask

  task automatic phase_mixed();
    phase = "mixed breaks";
    gen.set_contract(1, MAX_PACKET);
    gen.pace           = 1'b0;
    gen.tiny_pct       = 25;
    gen.idle_pct       = 45;
    gen.inner_idle_pct = 8;
    gen.stall_pct      = 1;
    gen.error_pct      = 3;
    gen.cut_pct        = 8;
    gen.orphan_pct     = 4;
    run_beats(20000);
    drain();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    bit break_arg;

    seed = plusarg_seed();
    void'($urandom(seed));
    contract_only    = $test$plusargs("contract_only");
    break_arg        = $test$plusargs("nwl_contract_break");

    rst_n            = 1'b0;
    seg_valid        = '0;
    gen              = new();
    cycle            = 0;
    errors           = 0;
    error_prints     = 0;
    windows_checked  = 0;
    checkpoints      = 0;
    latency_same_min = 1 << 30;
    latency_same_max = 0;
    latency_next_min = 1 << 30;
    latency_next_max = 0;
    latency_late     = 0;
    bus_level        = 0;
    bus_min          = 0;
    bus_breaks       = 0;
    epoch            = '0;
    prog_ok          = 1'b1;
    prev_reset       = 1'b1;
    prev_beat        = idle_beat();
    drive_beat       = idle_beat();
    drive_reset      = 1'b1;
    clear_port_totals();
    phase = "reset";
    model = new();

    if (contract_only == break_arg) begin
      fail("run needs exactly one of +contract_only and +nwl_contract_break");
    end

    pulse_reset(4);

    phase_aligned_64();
    phase_65_worst();
    phase_random_sizes();

    if (contract_only) begin
      if (bus_breaks != 0) fail($sformatf("stimulus broke the 2n+16 rule %0d times", bus_breaks));
      if (model.start_drop + model.fifo_drop + model.open_start + model.timeout + model.orphan != 0)
      begin
        fail("contract stimulus produced contract-break events");
      end
    end else begin
      phase_stalls();
      phase_tiny();
      phase_cut_orphan();
      phase_directed();
      phase_overflow();
      phase_reset();
      phase_mixed();

      // Every break kind must have been driven
      phase = "coverage";
      if (model.surplus_seen == 0) fail("no surplus window driven");
      if (model.cut_seen == 0) fail("no window cut short");
      if (model.eight_start_beats == 0) fail("no beat with eight starts");
      if (model.multi_open_beats == 0) fail("no beat with two starts inside open packets");
      if (model.edge_wait_seen == 0) fail("no window done on the last beat of its wait");
      if (model.fifo_peak < WFIFO_DEPTH) fail("window FIFO never full in the model");
    end
    if (model.long_seen == 0) fail("no long packet driven");

    $display("seed %0d, %0d cycles, %0d windows checked, %0d checkpoints", seed, cycle,
             windows_checked, checkpoints);
    $display("model FIFO peak %0d, bus 2n+16 breaks %0d", model.fifo_peak, bus_breaks);
    $display("start beat to o_win, done in start beat: %0d..%0d cycles", latency_same_min,
             latency_same_max);
    $display("start beat to o_win, done in next beat: %0d..%0d cycles", latency_next_min,
             latency_next_max);
    $display("windows queued behind others: %0d", latency_late);
    $display("beats with eight starts %0d, with two or more starts in open packets %0d",
             model.eight_start_beats, model.multi_open_beats);
    verdict(errors, "tb_nwl_rx");
  end

endmodule
