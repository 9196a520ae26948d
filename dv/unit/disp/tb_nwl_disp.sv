// =============================================================================
// tb_nwl_disp.sv : Unit testbench for engine dispatch
// =============================================================================

module tb_nwl_disp;
  import nwl_pkg::*;
  import nwl_tb_unit_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int LANE_COUNT = 2;
  localparam int CYCLES = 20000;
  localparam int TABLE_EVERY = 1000;
  localparam int ERROR_LIMIT = 20;

  localparam int WIN_BITS_ALL = $bits(nwl_win_t);
  localparam int WIN_WORDS = (WIN_BITS_ALL + 31) / 32;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                               clk;
  logic                                               rst_n;
  logic            [  LANE_COUNT-1:0]                 win_valid;
  nwl_win_t        [  LANE_COUNT-1:0]                 win;
  nwl_port_entry_t [  BANK_COUNT-1:0][PORT_COUNT-1:0] port_table;
  logic            [ENGINE_COUNT-1:0]                 ctx_valid;
  nwl_ctx_t        [ENGINE_COUNT-1:0]                 ctx;

  nwl_disp u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_win_valid (win_valid),
      .i_win       (win),
      .i_port_table(port_table),
      .o_ctx_valid (ctx_valid),
      .o_ctx       (ctx)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  longint                      cycle;
  int                          errors;
  longint                      sent;
  logic     [ENGINE_COUNT-1:0] expect_valid;
  nwl_ctx_t [ENGINE_COUNT-1:0] expect_ctx;
  logic     [ENGINE_COUNT-1:0] next_valid;
  nwl_ctx_t [ENGINE_COUNT-1:0] next_ctx;
  longint                      count_active;
  longint                      count_rx_error;
  longint                      count_not_enabled;
  longint                      count_no_port;

  function automatic void fail(input string msg);
    count_error(errors, ERROR_LIMIT, $sformatf("ERROR cycle %0d: %s", cycle, msg));
  endfunction

  function automatic nwl_win_t random_win();
    nwl_win_t out;
    out          = nwl_win_t'(WIN_BITS_ALL'(random_words(WIN_WORDS)));
    out.rx_error = $urandom_range(0, 6) == 0;
    out.prog_ok  = $urandom_range(0, 6) != 0;
    return out;
  endfunction

  task automatic random_table();
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      for (int port = 0; port < PORT_COUNT; port++) begin
        port_table[bank][port].valid        = $urandom_range(0, 3) != 0;
        port_table[bank][port].start_index  = UC_INDEX_BITS'($urandom());
        port_table[bank][port].start_offset = 8'($urandom());
      end
    end
  endtask

  // Start context as given in the Programming Reference, section 1
  function automatic nwl_ctx_t start_ctx(input nwl_win_t value);
    nwl_port_entry_t entry;
    nwl_ctx_t        out;
    entry        = port_table[value.epoch[0]][value.port];
    out          = '0;
    out.window   = value.data;
    out.win_len  = value.len;
    out.long_pkt = value.long_pkt;
    out.seq      = value.seq;
    out.port     = value.port;
    out.epoch    = value.epoch;
    out.gap      = value.gap;
    out.exc.step = STEP_NONE;
    out.state    = 2'(ST_EXCEPT);
    if (value.rx_error) begin
      out.exc.kind = 4'(EXC_RX_ERROR);
      count_rx_error++;
    end else if (!value.prog_ok) begin
      out.exc.kind = 4'(EXC_NO_PROGRAM);
      count_not_enabled++;
    end else if (!entry.valid) begin
      out.exc.kind = 4'(EXC_NO_PROGRAM);
      count_no_port++;
    end else begin
      out.exc    = '0;
      out.state  = 2'(ST_ACTIVE);
      out.index  = entry.start_index;
      out.offset = 16'(entry.start_offset);
      count_active++;
    end
    return out;
  endfunction

  function automatic void compare_ctx(input int engine, input nwl_ctx_t got, input nwl_ctx_t want);
    string diff;
    if (got == want) begin
      return;
    end
    diff = "";
    if (got.window != want.window) diff = {diff, " window"};
    if (got.win_len != want.win_len) diff = {diff, " win_len"};
    if (got.long_pkt != want.long_pkt) diff = {diff, " long_pkt"};
    if (got.seq != want.seq) diff = {diff, " seq"};
    if (got.port != want.port) diff = {diff, " port"};
    if (got.epoch != want.epoch) diff = {diff, " epoch"};
    if (got.gap != want.gap) diff = {diff, " gap"};
    if (got.state != want.state) diff = {diff, " state"};
    if (got.index != want.index) diff = {diff, " index"};
    if (got.offset != want.offset) diff = {diff, " offset"};
    if (got.key != want.key) diff = {diff, " key"};
    if (got.map != want.map) diff = {diff, " map"};
    if (got.map_count != want.map_count) diff = {diff, " map_count"};
    if (got.exc != want.exc) diff = {diff, " exc"};
    fail($sformatf("engine %0d context mismatch in%s (seq %0d)", engine, diff, want.seq));
  endfunction

  // ===========================================================================
  // Driver: packet n goes to engine n mod 2
  // ===========================================================================
  task automatic drive_cycle(input int count);
    @(negedge clk);
    win_valid  = '0;
    next_valid = '0;
    for (int lane = 0; lane < count; lane++) begin
      int engine;
      engine             = int'(sent % ENGINE_COUNT);
      win_valid[lane]    = 1'b1;
      win[lane]          = random_win();
      next_valid[engine] = 1'b1;
      next_ctx[engine]   = start_ctx(win[lane]);
      sent++;
    end
  endtask

  // ===========================================================================
  // Checks, one register stage
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      expect_valid = '0;
    end else begin
      if (ctx_valid != expect_valid) begin
        fail($sformatf("engine valid %b, expected %b", ctx_valid, expect_valid));
      end
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        if (expect_valid[engine] && ctx_valid[engine]) begin
          compare_ctx(engine, ctx[engine], expect_ctx[engine]);
        end
      end
      expect_valid = next_valid;
      expect_ctx   = next_ctx;
    end
    cycle++;
  end

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    seed = plusarg_seed();
    void'($urandom(seed));

    cycle             = 0;
    errors            = 0;
    sent              = 0;
    count_active      = 0;
    count_rx_error    = 0;
    count_not_enabled = 0;
    count_no_port     = 0;
    next_valid        = '0;
    win_valid         = '0;
    win               = '0;
    random_table();

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Directed: one, two, one, so the toggle is seen to turn both ways
    drive_cycle(1);
    drive_cycle(2);
    drive_cycle(1);
    drive_cycle(0);
    drive_cycle(2);
    drive_cycle(1);

    // Random counts, port table changed now and then
    for (int i = 0; i < CYCLES; i++) begin
      if (i % TABLE_EVERY == 0) begin
        @(negedge clk);
        win_valid  = '0;
        next_valid = '0;
        random_table();
      end
      drive_cycle(int'($urandom_range(0, 2)));
    end
    drive_cycle(0);
    drive_cycle(0);

    if (count_active == 0 || count_rx_error == 0 || count_not_enabled == 0 || count_no_port == 0)
    begin
      fail("a start case was never reached");
    end

    $display("seed %0d: %0d windows, %0d active, %0d rx_error, %0d not enabled, %0d no port", seed,
             sent, count_active, count_rx_error, count_not_enabled, count_no_port);
    verdict(errors, "tb_nwl_disp");
  end

endmodule
