// =============================================================================
// tb_nwl_out.sv : Unit testbench for result merge and FIFO
// =============================================================================

module tb_nwl_out;
  import nwl_pkg::*;
  import nwl_tb_unit_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int LATENCY = 4;
  localparam int OUT_LANES = 2;
  localparam int SKID_LANES = 2;
  localparam int HOLD_LIMIT = RFIFO_DEPTH + SKID_LANES + OUT_LANES;
  localparam int GAP_MAX = (1 << GAP_BITS) - 1;
  localparam int RANDOM_CYCLES = 150000;
  localparam int DRAIN_LIMIT = 2000;
  localparam int ERROR_LIMIT = 20;

  localparam int CTX_BITS = $bits(nwl_ctx_t);
  localparam int RES_BITS = $bits(nwl_result_t);
  localparam int CTX_WORDS = (CTX_BITS + 31) / 32;
  localparam int RES_WORDS = (RES_BITS + 31) / 32;

  typedef struct {
    nwl_result_t res;
    longint      in_cycle;
  } item_t;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                           clk;
  logic                           rst_n;
  logic        [ENGINE_COUNT-1:0] ctx_valid;
  nwl_ctx_t    [ENGINE_COUNT-1:0] ctx;
  logic        [   OUT_LANES-1:0] res_valid;
  logic                           res_ready;
  nwl_result_t [   OUT_LANES-1:0] res;
  logic        [             1:0] drop;

  nwl_out u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_ctx_valid(ctx_valid),
      .i_ctx      (ctx),
      .o_res_valid(res_valid),
      .i_res_ready(res_ready),
      .o_res      (res),
      .o_drop     (drop)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  longint                      cycle;
  int                          errors;
  bit                          check_latency;

  // Generator
  longint                      sent;
  logic        [         31:0] gen_seq;
  item_t                       drive_q       [$];

  // Model
  item_t                       pending_q     [$];
  item_t                       expect_q      [$];
  int                          occupancy;
  int                          written_last;
  int                          drop_expect;
  int                          carry;
  longint                      kept;
  longint                      dropped;
  longint                      dut_dropped;
  longint                      delivered;
  longint                      shown_cycle;
  longint                      split_pairs;
  longint                      saturated;
  longint                      latency_min;
  longint                      latency_max;
  logic        [         31:0] last_seq;
  bit                          have_last;
  int                          outside_last;
  logic        [OUT_LANES-1:0] prev_valid;
  logic                        prev_ready;
  nwl_result_t [OUT_LANES-1:0] prev_res;

  // Output rate
  longint                      pair_checks;
  longint                      short_loads;
  longint                      skid_merges;
  longint                      skid_top_ups;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic void fail(input string msg);
    count_error(errors, ERROR_LIMIT, $sformatf("ERROR cycle %0d: %s", cycle, msg));
  endfunction

  function automatic int sat_gap(input longint value);
    return (value > GAP_MAX) ? GAP_MAX : int'(value);
  endfunction

  function automatic nwl_ctx_t random_ctx();
    return nwl_ctx_t'(CTX_BITS'(random_words(CTX_WORDS)));
  endfunction

  function automatic nwl_result_t random_result();
    return nwl_result_t'(RES_BITS'(random_words(RES_WORDS)));
  endfunction

  // Next packet in start order, with its own gap and a matching seq
  function automatic nwl_result_t next_result();
    nwl_result_t next;
    int          pick;
    next = random_result();
    pick = int'($urandom_range(0, 99));
    if (pick < 80) begin
      next.gap = '0;
    end else if (pick < 94) begin
      next.gap = GAP_BITS'($urandom_range(1, 5));
    end else if (pick < 99) begin
      next.gap = GAP_BITS'($urandom_range(6, GAP_MAX - 1));
    end else begin
      next.gap = GAP_BITS'(GAP_MAX);
    end
    if (next.gap == GAP_BITS'(GAP_MAX)) begin
      next.seq = gen_seq + 32'(GAP_MAX + 1) + 32'($urandom_range(0, 100000));
    end else begin
      next.seq = gen_seq + 32'd1 + 32'(next.gap);
    end
    gen_seq = next.seq;
    return next;
  endfunction

  // Context at the exit of the last step, carrying the result fields
  function automatic nwl_ctx_t ctx_from_result(input nwl_result_t value);
    nwl_ctx_t out;
    out           = random_ctx();
    out.seq       = value.seq;
    out.port      = value.port;
    out.epoch     = value.epoch;
    out.key       = value.key;
    out.map       = value.map;
    out.map_count = value.map_count;
    out.offset    = value.end_offset;
    out.exc       = value.exc;
    out.gap       = value.gap;
    return out;
  endfunction

  function automatic void compare_result(input int lane, input nwl_result_t got,
                                         input nwl_result_t want);
    string diff;
    if (got == want) begin
      return;
    end
    diff = "";
    if (got.seq != want.seq) diff = {diff, " seq"};
    if (got.port != want.port) diff = {diff, " port"};
    if (got.epoch != want.epoch) diff = {diff, " epoch"};
    if (got.key != want.key) diff = {diff, " key"};
    if (got.map != want.map) diff = {diff, " map"};
    if (got.map_count != want.map_count) diff = {diff, " map_count"};
    if (got.end_offset != want.end_offset) diff = {diff, " end_offset"};
    if (got.exc != want.exc) diff = {diff, " exc"};
    if (got.gap != want.gap) diff = {diff, " gap"};
    fail($sformatf(
         "lane %0d result mismatch in%s (seq got %0d want %0d, gap got %0d want %0d)",
         lane,
         diff,
         got.seq,
         want.seq,
         got.gap,
         want.gap
         ));
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================
  task automatic drive_cycle(input int count, input bit ready);
    @(negedge clk);
    ctx_valid = '0;
    for (int lane = 0; lane < count; lane++) begin
      item_t item;
      int    engine;
      engine            = int'(sent % ENGINE_COUNT);
      item.res          = next_result();
      item.in_cycle     = cycle;
      ctx_valid[engine] = 1'b1;
      ctx[engine]       = ctx_from_result(item.res);
      drive_q.push_back(item);
      sent++;
    end
    res_ready = ready;

    // A skid holding one result meets a bank entry
    #1;
    if (rst_n && u_dut.skid_one && (u_dut.held_r != '0)) begin
      if (u_dut.out_load) begin
        skid_merges++;
      end else begin
        skid_top_ups++;
      end
    end
  endtask

  task automatic idle(input int cycles, input bit ready);
    for (int i = 0; i < cycles; i++) begin
      drive_cycle(0, ready);
    end
  endtask

  // ===========================================================================
  // Reference model and checks
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      drive_q.delete();
      pending_q.delete();
      expect_q.delete();
      occupancy    = 0;
      written_last = 0;
      drop_expect  = 0;
      carry        = 0;
      have_last    = 1'b0;
      outside_last = 0;
      prev_valid   = '0;
      prev_ready   = 1'b0;
    end else begin
      int new_lanes;
      int outside;
      int left_fifo;
      int room;
      int written;
      int lost;
      int waiting;

      // Output register holds under backpressure
      if (prev_valid != '0 && !prev_ready) begin
        if (res_valid != prev_valid) begin
          fail("valid lanes changed while ready was low");
        end
        for (int lane = 0; lane < OUT_LANES; lane++) begin
          if (prev_valid[lane] && res[lane] != prev_res[lane]) begin
            fail($sformatf("lane %0d data changed while ready was low", lane));
          end
        end
      end
      if (res_valid[1] && !res_valid[0]) begin
        fail("lane 1 valid without lane 0");
      end

      // Results taken into the output register at the last edge
      new_lanes = 0;
      if (prev_valid == '0 || prev_ready) begin
        new_lanes = $countones(res_valid);
        if (new_lanes != 0) begin
          shown_cycle = cycle;
        end
      end

      // FIFO occupancy as seen by the room check in this cycle. Results leave
      // the FIFO into the output or the skid register, whose fill is read from
      // the design.
      outside   = $countones(res_valid) + $countones(u_dut.skid_valid_r);
      left_fifo = outside - outside_last;
      if (prev_ready) begin
        left_fifo += $countones(prev_valid);
      end
      outside_last = outside;
      occupancy = occupancy + written_last - left_fifo;
      if (occupancy < 0 || occupancy > RFIFO_DEPTH) begin
        fail($sformatf("model occupancy %0d out of range", occupancy));
      end

      // Drop count, reported one cycle after the room check
      dut_dropped += longint'(drop);
      if (int'(drop) != drop_expect) begin
        fail($sformatf("o_drop %0d, expected %0d", drop, drop_expect));
      end

      // An output loaded while two results have waited at least the latency
      // must show both. The cycle in which ready rises shows the held lanes
      // and is not a load.
      waiting = 0;
      foreach (expect_q[index]) begin
        if (waiting == OUT_LANES || expect_q[index].in_cycle > cycle - LATENCY) begin
          break;
        end
        waiting++;
      end
      if ((prev_valid == '0 || prev_ready) && waiting == OUT_LANES) begin
        pair_checks++;
        if (res_valid != 2'b11) begin
          short_loads++;
          fail($sformatf("%0d lanes loaded with %0d results waiting", $countones(res_valid), waiting
               ));
        end
      end

      // Transfer
      if (res_valid[0] && res_ready) begin
        for (int lane = 0; lane < OUT_LANES; lane++) begin
          if (res_valid[lane]) begin
            item_t  want;
            longint latency;
            if (expect_q.size() == 0) begin
              fail($sformatf("lane %0d result seq %0d with none expected", lane, res[lane].seq));
            end else begin
              want = expect_q.pop_front();
              compare_result(lane, res[lane], want.res);
              latency = shown_cycle - want.in_cycle;
              if (latency < latency_min) latency_min = latency;
              if (latency > latency_max) latency_max = latency;
              if (check_latency && latency != LATENCY) begin
                fail($sformatf("latency %0d cycles, expected %0d", latency, LATENCY));
              end
            end

            // Gap rule against the previous result
            if (have_last) begin
              logic [31:0] step;
              step = res[lane].seq - last_seq;
              if (res[lane].gap == GAP_BITS'(GAP_MAX)) begin
                if (step < 32'(GAP_MAX + 1)) begin
                  fail($sformatf("seq %0d after %0d with saturated gap", res[lane].seq, last_seq));
                end
              end else if (step != 32'd1 + 32'(res[lane].gap)) begin
                fail($sformatf(
                     "seq %0d after %0d with gap %0d", res[lane].seq, last_seq, res[lane].gap));
              end
            end
            if (res[lane].gap == GAP_BITS'(GAP_MAX)) begin
              saturated++;
            end
            last_seq  = res[lane].seq;
            have_last = 1'b1;
            delivered++;
          end
        end
      end

      // Room check on the results merged in the last cycle, older first
      room    = RFIFO_DEPTH - occupancy;
      written = 0;
      lost    = 0;
      while (pending_q.size() != 0) begin
        item_t item;
        item = pending_q.pop_front();
        if (room > 0) begin
          item.res.gap = GAP_BITS'(sat_gap(longint'(item.res.gap) + longint'(carry)));
          carry        = 0;
          expect_q.push_back(item);
          room--;
          written++;
          kept++;
        end else begin
          carry = sat_gap(longint'(carry) + 1 + longint'(item.res.gap));
          lost++;
          dropped++;
        end
      end
      if (written != 0 && lost != 0) begin
        split_pairs++;
      end
      written_last = written;
      drop_expect  = lost;

      // Results presented in this cycle
      while (drive_q.size() != 0) begin
        pending_q.push_back(drive_q.pop_front());
      end

      prev_valid = res_valid;
      prev_ready = res_ready;
      prev_res   = res;
    end
    cycle++;
  end

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic phase_latency();
    check_latency = 1'b1;
    drive_cycle(1, 1'b1);
    idle(10, 1'b1);
    drive_cycle(2, 1'b1);
    idle(10, 1'b1);
    drive_cycle(1, 1'b1);
    drive_cycle(2, 1'b1);
    drive_cycle(1, 1'b1);
    idle(10, 1'b1);
    check_latency = 1'b0;
  endtask

  // Two per cycle with ready high runs at the input rate
  task automatic phase_line_rate();
    longint dropped_before;
    dropped_before = dropped;
    check_latency  = 1'b1;
    for (int i = 0; i < 500; i++) begin
      drive_cycle(2, 1'b1);
    end
    for (int i = 0; i < 500; i++) begin
      drive_cycle(int'($urandom_range(0, 2)), 1'b1);
    end
    idle(10, 1'b1);
    check_latency = 1'b0;
    if (dropped != dropped_before) begin
      fail("results dropped with ready held high");
    end
  endtask

  // Fill past capacity with ready low, then drain at two per cycle
  task automatic phase_fill_drain();
    longint held;
    int     full_cycles;
    int     part_cycles;
    bit     started;
    for (int i = 0; i < 40; i++) begin
      drive_cycle(2, 1'b0);
    end
    idle(10, 1'b0);
    held = kept - delivered;
    if (held != longint'(HOLD_LIMIT)) begin
      fail($sformatf("%0d results held at a full FIFO, expected %0d", held, HOLD_LIMIT));
    end

    full_cycles = 0;
    part_cycles = 0;
    started     = 1'b0;
    for (int i = 0; i < HOLD_LIMIT + 10; i++) begin
      drive_cycle(0, 1'b1);
      #1;
      if (res_valid == 2'b11) begin
        full_cycles++;
        started = 1'b1;
      end else if (res_valid != 2'b00) begin
        part_cycles++;
      end else if (started) begin
        break;
      end
    end
    if (full_cycles != HOLD_LIMIT / OUT_LANES || part_cycles != 0) begin
      fail($sformatf(
           "drain ran %0d full and %0d partial cycles, expected %0d full",
           full_cycles,
           part_cycles,
           HOLD_LIMIT / OUT_LANES
           ));
    end
    idle(10, 1'b1);
  endtask

  // Stall with one result shown and the next one going to the skid register,
  // then more results and ready high. The more results arrive before ready
  // rises, the more the skid tops up from the banks, and a result reaching
  // the banks in the cycle ready rises merges with the skid entry.
  task automatic resume_case(input int more, input int low_after);
    idle(10, 1'b1);
    drive_cycle(1, 1'b1);
    drive_cycle(1, 1'b1);
    idle(2, 1'b1);
    idle(3, 1'b0);
    for (int i = 0; i < more; i++) begin
      drive_cycle((i == 0 && more % 2 == 1) ? 1 : 2, 1'b0);
    end
    idle(low_after, 1'b0);
    idle(RFIFO_DEPTH, 1'b1);
  endtask

  task automatic phase_resume();
    longint checks_before;
    longint merges_before;
    longint top_ups_before;
    checks_before  = pair_checks;
    merges_before  = skid_merges;
    top_ups_before = skid_top_ups;
    for (int more = 1; more <= 4; more++) begin
      for (int low_after = 0; low_after <= 4; low_after++) begin
        resume_case(more, low_after);
      end
    end

    // Single result in the skid, FIFO full behind it
    resume_case(RFIFO_DEPTH / OUT_LANES + 1, 10);
    if (pair_checks == checks_before) begin
      fail("no output loaded with two results waiting in the resume phase");
    end
    if (skid_merges == merges_before) begin
      fail("no skid entry merged with a bank entry at an output load");
    end
    if (skid_top_ups == top_ups_before) begin
      fail("no skid entry topped up from the banks while the output was held");
    end
  endtask

  // Random traffic and backpressure, including stalls that overflow the FIFO
  task automatic phase_random();
    longint start;
    start = cycle;
    while (cycle - start < RANDOM_CYCLES) begin
      int length;
      int rate;
      int ready_mode;
      int stall;
      length     = int'($urandom_range(20, 2000));
      rate       = int'($urandom_range(0, 3));
      ready_mode = int'($urandom_range(0, 3));
      stall      = int'($urandom_range(50, 400));
      for (int i = 0; i < length; i++) begin
        int count;
        bit ready;
        case (rate)
          0: count = ($urandom_range(0, 3) == 0) ? 1 : 0;
          1: count = int'($urandom_range(0, 2));
          2: count = ($urandom_range(0, 3) == 0) ? 1 : 2;
          default: count = 2;
        endcase
        case (ready_mode)
          0: ready = 1'b1;
          1: ready = $urandom_range(0, 1) == 1;
          2: ready = $urandom_range(0, 9) != 0;
          default: ready = i >= stall;
        endcase
        drive_cycle(count, ready);
      end
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    seed = plusarg_seed();
    void'($urandom(seed));

    cycle         = 0;
    errors        = 0;
    check_latency = 1'b0;
    sent          = 0;
    gen_seq       = $urandom();
    kept          = 0;
    dropped       = 0;
    dut_dropped   = 0;
    delivered     = 0;
    shown_cycle   = 0;
    split_pairs   = 0;
    saturated     = 0;
    latency_min   = 64'h7fff_ffff_ffff_ffff;
    latency_max   = 0;
    pair_checks   = 0;
    short_loads   = 0;
    skid_merges   = 0;
    skid_top_ups  = 0;
    ctx_valid     = '0;
    ctx           = '0;
    res_ready     = 1'b0;

    rst_n         = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    phase_latency();
    phase_line_rate();
    phase_fill_drain();
    phase_resume();
    phase_random();

    // Drain
    for (int i = 0; i < DRAIN_LIMIT && (expect_q.size() != 0 || pending_q.size() != 0); i++) begin
      drive_cycle(0, 1'b1);
    end
    idle(10, 1'b1);

    if (expect_q.size() != 0) begin
      fail($sformatf("%0d results never delivered", expect_q.size()));
    end
    if (kept + dropped != sent) begin
      fail($sformatf("sent %0d, kept %0d, dropped %0d", sent, kept, dropped));
    end
    if (dut_dropped != dropped) begin
      fail($sformatf("o_drop total %0d, expected %0d", dut_dropped, dropped));
    end
    if (delivered != kept) begin
      fail($sformatf("delivered %0d, expected %0d", delivered, kept));
    end

    // Scenarios the random phase must reach
    if (split_pairs == 0) begin
      fail("no pair arrived with room for one");
    end
    if (saturated == 0) begin
      fail("no result delivered with a saturated gap");
    end

    $display("seed %0d: %0d cycles, %0d sent, %0d delivered, %0d dropped", seed, cycle, sent,
             delivered, dropped);
    $display("%0d pairs split at a full FIFO, %0d saturated gaps", split_pairs, saturated);
    $display("latency %0d to %0d cycles (target %0d with an empty FIFO)", latency_min, latency_max,
             LATENCY);
    $display("%0d loads with two results waiting, %0d short, %0d skid merges, %0d skid top-ups",
             pair_checks, short_loads, skid_merges, skid_top_ups);
    verdict(errors, "tb_nwl_out");
  end

endmodule
