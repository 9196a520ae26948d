// =============================================================================
// tb_fv_nwl.sv : Random simulation of the formal harnesses
// =============================================================================

module tb_fv_nwl;
  import nwl_pkg::*, tb_fv_nwl_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int CYCLES = 40000;
  localparam int RESET_AT = 25000;
  localparam int ACCESS_STEP = STEP_COUNT - 1;
  localparam int PHASE_MIN = 20;
  localparam int PHASE_MAX = 400;
  localparam int WFIFO_ORD_BITS = $clog2(WFIFO_DEPTH) + 2;
  localparam int OUT_ORD_BITS = $clog2(RFIFO_DEPTH) + 2;
  localparam int TRACKS = 4;
  localparam int WIN_WORDS = ($bits(nwl_win_t) + 31) / 32;
  localparam int CTX_WORDS = ($bits(nwl_ctx_t) + 31) / 32;
  localparam logic [GAP_BITS-1:0] GAP_MAX = '1;

  // Entries followed by the harness copies
  localparam int WFIFO_TRACK[TRACKS] = '{0, 1, 6, 109};
  localparam int OUT_TRACK[TRACKS] = '{0, 1, 9, 130};

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Random helpers
  // ===========================================================================
  function automatic nwl_win_t random_win();
    logic [WIN_WORDS*32-1:0] bits;
    for (int word = 0; word < WIN_WORDS; word++) begin
      bits[word*32+:32] = $urandom();
    end
    return nwl_win_t'(bits[$bits(nwl_win_t)-1:0]);
  endfunction

  function automatic nwl_ctx_t random_ctx();
    logic [CTX_WORDS*32-1:0] bits;
    for (int word = 0; word < CTX_WORDS; word++) begin
      bits[word*32+:32] = $urandom();
    end
    return nwl_ctx_t'(bits[$bits(nwl_ctx_t)-1:0]);
  endfunction

  // Mostly no loss upstream, sometimes a few, rarely a saturated count
  function automatic logic [GAP_BITS-1:0] random_gap();
    int pick;
    pick = int'($urandom_range(0, 99));
    if (pick < 80) begin
      return '0;
    end else if (pick < 97) begin
      return GAP_BITS'($urandom_range(1, 9));
    end
    return GAP_MAX;
  endfunction

  // ===========================================================================
  // Window FIFO stimulus
  // ===========================================================================
  logic     [WFIFO_BANKS-1:0] wf_valid;
  nwl_win_t [WFIFO_BANKS-1:0] wf_win;
  logic     [   SEQ_BITS-1:0] wf_seq;
  int                         wf_rate;

  for (genvar track = 0; track < TRACKS; track++) begin : g_wfifo
    fv_nwl_wfifo u_fv (
        .i_clk     (clk),
        .i_rst_n   (rst_n),
        .i_wr_valid(wf_valid),
        .i_wr_win  (wf_win),
        .i_track   (WFIFO_ORD_BITS'(WFIFO_TRACK[track]))
    );
  end

  task automatic drive_wfifo();
    int count;
    count = (wf_rate == 0) ? int'($urandom_range(0, 2)) : int'($urandom_range(2, 4));
    wf_valid = '0;
    for (int lane = 0; lane < WFIFO_BANKS; lane++) begin
      wf_win[lane] = random_win();
      if (lane < count) begin
        wf_valid[lane]   = 1'b1;
        wf_win[lane].gap = random_gap();
        wf_win[lane].seq = wf_seq + 32'(wf_win[lane].gap) + 32'd1;
        if (wf_win[lane].gap == GAP_MAX) begin
          wf_win[lane].seq = wf_win[lane].seq + 32'($urandom_range(0, 1000));
        end
        wf_seq = wf_win[lane].seq;
      end
    end
  endtask

  // ===========================================================================
  // Result merge stimulus
  // ===========================================================================
  logic     [ENGINE_COUNT-1:0] out_ctx_valid;
  nwl_ctx_t [ENGINE_COUNT-1:0] out_ctx;
  logic                        out_ready;
  logic                        out_turn;
  logic     [    SEQ_BITS-1:0] out_seq;
  int                          out_rate;
  int                          out_ready_mode;

  for (genvar track = 0; track < TRACKS; track++) begin : g_out
    fv_nwl_out u_fv (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_ctx_valid(out_ctx_valid),
        .i_ctx      (out_ctx),
        .i_res_ready(out_ready),
        .i_track    (OUT_ORD_BITS'(OUT_TRACK[track]))
    );
  end

  // The engine named by the turn takes the older packet
  task automatic drive_out();
    int count;
    count = (out_rate == 0) ? int'($urandom_range(0, 1)) : int'($urandom_range(1, 2));
    out_ctx_valid = '0;
    for (int lane = 0; lane < ENGINE_COUNT; lane++) begin
      logic engine;
      engine = out_turn ^ lane[0];
      out_ctx[engine] = random_ctx();
      if (lane < count) begin
        out_ctx_valid[engine] = 1'b1;
        out_ctx[engine].seq   = out_seq;
        out_ctx[engine].gap   = random_gap();
        out_seq               = out_seq + 32'd1;
      end
    end
    if (count == 1) begin
      out_turn = !out_turn;
    end
    case (out_ready_mode)
      0:       out_ready = 1'b1;
      1:       out_ready = 1'b0;
      default: out_ready = $urandom_range(0, 3) != 0;
    endcase
  endtask

  // ===========================================================================
  // Dispatch stimulus
  // ===========================================================================
  logic            [           1:0]                 disp_valid;
  nwl_win_t        [           1:0]                 disp_win;
  nwl_port_entry_t [BANK_COUNT-1:0][PORT_COUNT-1:0] disp_table;

  fv_nwl_disp u_fv_disp (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_win_valid (disp_valid),
      .i_win       (disp_win),
      .i_port_table(disp_table)
  );

  task automatic drive_disp();
    int count;
    count = int'($urandom_range(0, 2));
    for (int lane = 0; lane < 2; lane++) begin
      disp_valid[lane] = lane < count;
      disp_win[lane]   = random_win();
    end
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      for (int port = 0; port < PORT_COUNT; port++) begin
        disp_table[bank][port] = nwl_port_entry_t'($urandom());
      end
    end
  endtask

  // ===========================================================================
  // Configuration stimulus
  // ===========================================================================
  // The cfg harness reads zero from the tables, the access harness reads the
  // stage of ACCESS_STEP, whose entries the replacement also clears
  logic                         cfg_psel;
  logic                         cfg_penable;
  logic                         cfg_pwrite;
  logic [            11:0]      cfg_paddr;
  logic [            31:0]      cfg_pwdata;
  logic [             3:0]      cfg_pstrb;
  logic                         cfg_commit;
  logic [  BANK_COUNT-1:0][2:0] cfg_inc;
  logic [  BANK_COUNT-1:0][2:0] cfg_dec;
  logic [ENGINE_COUNT-1:0]      cfg_exit_valid;
  logic [ENGINE_COUNT-1:0]      cfg_exit_bank;

  fv_nwl_cfg u_fv_cfg (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (cfg_psel),
      .i_penable     (cfg_penable),
      .i_pwrite      (cfg_pwrite),
      .i_paddr       (cfg_paddr),
      .i_pwdata      (cfg_pwdata),
      .i_pstrb       (cfg_pstrb),
      .i_pprot       (3'b000),
      .i_commit      (cfg_commit),
      .i_tbl_rdata   (TBL_DATA_BITS'(0)),
      .i_inflight_inc(cfg_inc),
      .i_inflight_dec(cfg_dec),
      .i_exit_valid  (cfg_exit_valid),
      .i_exit_bank   (cfg_exit_bank),
      .i_rx_evt      (nwl_rx_evt_t'(0)),
      .i_res_drop    (2'b00),
      .i_next_seq    (32'd0)
  );

  tb_fv_nwl_host u_host_cfg (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_pready      (u_fv_cfg.pready),
      .i_prdata      (u_fv_cfg.prdata),
      .i_pslverr     (u_fv_cfg.pslverr),
      .i_epoch       (u_fv_cfg.epoch),
      .o_psel        (cfg_psel),
      .o_penable     (cfg_penable),
      .o_pwrite      (cfg_pwrite),
      .o_paddr       (cfg_paddr),
      .o_pwdata      (cfg_pwdata),
      .o_pstrb       (cfg_pstrb),
      .o_commit      (cfg_commit),
      .o_inflight_inc(cfg_inc),
      .o_inflight_dec(cfg_dec),
      .o_exit_valid  (cfg_exit_valid),
      .o_exit_bank   (cfg_exit_bank)
  );

  // ===========================================================================
  // Table access stimulus
  // ===========================================================================
  logic                         acc_psel;
  logic                         acc_penable;
  logic                         acc_pwrite;
  logic [            11:0]      acc_paddr;
  logic [            31:0]      acc_pwdata;
  logic [             3:0]      acc_pstrb;
  logic                         acc_commit;
  logic [  BANK_COUNT-1:0][2:0] acc_inc;
  logic [  BANK_COUNT-1:0][2:0] acc_dec;
  logic [ENGINE_COUNT-1:0]      acc_exit_valid;
  logic [ENGINE_COUNT-1:0]      acc_exit_bank;

  fv_nwl_access u_fv_access (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (acc_psel),
      .i_penable     (acc_penable),
      .i_pwrite      (acc_pwrite),
      .i_paddr       (acc_paddr),
      .i_pwdata      (acc_pwdata),
      .i_pstrb       (acc_pstrb),
      .i_pprot       (3'b000),
      .i_commit      (acc_commit),
      .i_inflight_inc(acc_inc),
      .i_inflight_dec(acc_dec),
      .i_exit_valid  (acc_exit_valid),
      .i_exit_bank   (acc_exit_bank),
      .i_rx_evt      (nwl_rx_evt_t'(0)),
      .i_res_drop    (2'b00),
      .i_next_seq    (32'd0),
      .i_step        (STEP_BITS'(ACCESS_STEP))
  );

  tb_fv_nwl_host #(
      .TABLE_STEP(ACCESS_STEP)
  ) u_host_access (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_pready      (u_fv_access.pready),
      .i_prdata      (u_fv_access.prdata),
      .i_pslverr     (u_fv_access.pslverr),
      .i_epoch       (u_fv_access.epoch),
      .o_psel        (acc_psel),
      .o_penable     (acc_penable),
      .o_pwrite      (acc_pwrite),
      .o_paddr       (acc_paddr),
      .o_pwdata      (acc_pwdata),
      .o_pstrb       (acc_pstrb),
      .o_commit      (acc_commit),
      .o_inflight_inc(acc_inc),
      .o_inflight_dec(acc_dec),
      .o_exit_valid  (acc_exit_valid),
      .o_exit_bank   (acc_exit_bank)
  );

  // ===========================================================================
  // Event counts
  // ===========================================================================
  // Counted half a cycle before the edge that samples them. The checks
  // themselves sit in the harnesses, and a count of zero fails the run where
  // a check would otherwise have had nothing to look at.
  longint wf_writes;
  longint wf_drops;
  longint out_sent;
  longint out_drops;
  longint out_drop_pairs;
  longint cfg_strobes;
  longint acc_strobes;
  longint acc_uc_writes;
  longint acc_tc_reach;
  longint acc_port_writes;
  longint acc_check_port;

  task automatic count_events();
    if (rst_n) begin
      wf_writes = wf_writes + longint'($countones(wf_valid));
      wf_drops  = wf_drops + longint'(g_wfifo[0].u_fv.drop_count);
      out_sent  = out_sent + longint'($countones(out_ctx_valid));
      out_drops = out_drops + longint'(g_out[0].u_fv.drop);
      if (g_out[0].u_fv.drop == 2'd2) begin
        out_drop_pairs++;
      end
      cfg_strobes = cfg_strobes + longint'(u_fv_cfg.strobe_accept);
      acc_strobes = acc_strobes + longint'(u_fv_access.u_cfg.strobe_accept);
      acc_uc_writes = acc_uc_writes + longint'(u_fv_access.uc_reach && u_fv_access.stage_req.write);
      acc_tc_reach = acc_tc_reach + longint'(u_fv_access.tc_reach);
      acc_port_writes = acc_port_writes + longint'(u_fv_access.u_cfg.port_write);
      acc_check_port = acc_check_port + longint'(u_fv_access.check_port_reach);
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    int phase_left;
    bit starting;
    seed_random();

    rst_n          = 1'b0;
    wf_valid       = '0;
    wf_seq         = '1;
    wf_rate        = 0;
    out_ctx_valid  = '0;
    out_ready      = 1'b1;
    out_turn       = 1'b0;
    out_seq        = '0;
    out_rate       = 0;
    out_ready_mode = 0;
    disp_valid     = '0;
    u_host_cfg.start();
    u_host_access.start();
    starting        = 1'b1;
    phase_left      = 0;
    wf_writes       = 0;
    wf_drops        = 0;
    out_sent        = 0;
    out_drops       = 0;
    out_drop_pairs  = 0;
    cfg_strobes     = 0;
    acc_strobes     = 0;
    acc_uc_writes   = 0;
    acc_tc_reach    = 0;
    acc_port_writes = 0;
    acc_check_port  = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      u_host_cfg.follow_lag();
      u_host_access.follow_lag();

      if ((cycle < 4) || ((cycle >= RESET_AT) && (cycle < RESET_AT + 3))) begin
        rst_n = 1'b0;
        wf_seq = '1;
        out_turn = 1'b0;
        out_seq = '0;
      end else begin
        rst_n = 1'b1;
      end

      // Phases of load, backpressure and quiet
      if (phase_left == 0) begin
        phase_left     = int'($urandom_range(PHASE_MIN, PHASE_MAX));
        wf_rate        = int'($urandom_range(0, 1));
        out_rate       = int'($urandom_range(0, 1));
        out_ready_mode = int'($urandom_range(0, 2));
        starting       = $urandom_range(0, 3) != 0;
      end
      phase_left--;

      drive_disp();
      u_host_cfg.drive(!rst_n, starting);
      u_host_access.drive(!rst_n, starting);
      if (rst_n) begin
        drive_wfifo();
        drive_out();
      end else begin
        wf_valid      = '0;
        out_ctx_valid = '0;
      end

      #1;
      count_events();
    end

    $display("wfifo: %0d writes, %0d dropped; out: %0d sent, %0d dropped, %0d pair drops",
             wf_writes, wf_drops, out_sent, out_drops, out_drop_pairs);
    $display("cfg: %0d CMD writes, %0d programs, %0d accepted strobes", u_host_cfg.cmd_writes,
             u_host_cfg.programs, cfg_strobes);
    $display("access: step %0d, %0d CMD writes, %0d programs, %0d accepted strobes", ACCESS_STEP,
             u_host_access.cmd_writes, u_host_access.programs, acc_strobes);
    $display(
        "access: %0d microcode writes, %0d transition cycles, %0d port writes, %0d check reads",
        acc_uc_writes, acc_tc_reach, acc_port_writes, acc_check_port);

    require("window FIFO drops", wf_drops, 1);
    require("result pair drops", out_drop_pairs, 1);
    require("cfg accepted strobes", cfg_strobes, 1);
    require("access accepted strobes", acc_strobes, 1);
    require("access microcode writes", acc_uc_writes, 1);
    require("access transition accesses", acc_tc_reach, 1);
    require("access port writes", acc_port_writes, 1);
    require("access check port reads", acc_check_port, 1);
    finish_run();
  end

endmodule
