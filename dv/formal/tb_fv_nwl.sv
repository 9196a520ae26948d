// =============================================================================
// tb_fv_nwl.sv : Random simulation of the formal harnesses
// =============================================================================

module tb_fv_nwl;
  import nwl_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int CYCLES = 40000;
  localparam int RESET_AT = 25000;
  localparam int PHASE_MIN = 20;
  localparam int PHASE_MAX = 400;
  localparam int WFIFO_ORD_BITS = $clog2(WFIFO_DEPTH) + 2;
  localparam int OUT_ORD_BITS = $clog2(RFIFO_DEPTH) + 2;
  localparam int TRACKS = 4;
  localparam int WIN_WORDS = ($bits(nwl_win_t) + 31) / 32;
  localparam int CTX_WORDS = ($bits(nwl_ctx_t) + 31) / 32;
  localparam int FLIGHT_MAX = (1 << INFLIGHT_BITS) - 1;
  localparam int INC_LAG_MIN = STAMP_LAG - 2;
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
  longint                     wf_writes;
  longint                     wf_drops;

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
  longint                      out_sent;
  longint                      out_drops;
  longint                      out_drop_pairs;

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
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic   [            11:0]      paddr;
  logic   [            31:0]      pwdata;
  logic   [             3:0]      pstrb;
  logic                           commit;
  logic   [  BANK_COUNT-1:0][2:0] flight_inc;
  logic   [  BANK_COUNT-1:0][2:0] flight_dec;
  logic   [ENGINE_COUNT-1:0]      exit_valid;
  logic   [ENGINE_COUNT-1:0]      exit_bank;
  int                             flight     [BANK_COUNT];
  int                             lag        [BANK_COUNT];
  logic                           lag_active;
  longint                         cmd_writes;

  fv_nwl_cfg u_fv_cfg (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (3'b000),
      .i_commit      (commit),
      .i_tbl_rdata   (TBL_DATA_BITS'(0)),
      .i_inflight_inc(flight_inc),
      .i_inflight_dec(flight_dec),
      .i_exit_valid  (exit_valid),
      .i_exit_bank   (exit_bank),
      .i_rx_evt      (nwl_rx_evt_t'(0)),
      .i_res_drop    (2'b00),
      .i_next_seq    (32'd0)
  );

  // Stamp lag of each bank at the coming edge, as nwl_commit keeps it. It is
  // loaded while the bank is active and counts down after, one edge behind.
  task automatic follow_lag();
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      if (!rst_n) begin
        lag[bank] = 0;
      end else if (lag_active == bank[0]) begin
        lag[bank] = STAMP_LAG;
      end else if (lag[bank] > 0) begin
        lag[bank]--;
      end
    end
    lag_active = u_fv_cfg.epoch[0];
  endtask

  // Starts come in bursts, and every packet leaves by a drop or an exit.
  // Starts are counted into a bank only while its stamp lag is at least
  // STAMP_LAG - 2, as nwl_rx counts them. A count outside the lag would put
  // packets into a bank after a table command was accepted for it.
  task automatic drive_flight(input bit starting);
    int room[BANK_COUNT];
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      int add;
      add = starting ? int'($urandom_range(0, 7)) : 0;
      if ((flight[bank] + add > FLIGHT_MAX) || (lag[bank] < INC_LAG_MIN)) begin
        add = 0;
      end
      flight_inc[bank] = 3'(add);
      room[bank] = flight[bank] + add;
      flight_dec[bank] = 3'($urandom_range(0, (room[bank] > 7) ? 7 : room[bank]));
      room[bank] = room[bank] - int'(flight_dec[bank]);
    end
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      int bank;
      bank = int'($urandom_range(0, 1));
      exit_bank[engine] = bank[0];
      exit_valid[engine] = (room[bank] > 0) && ($urandom_range(0, 1) != 0);
      if (exit_valid[engine]) begin
        room[bank]--;
      end
    end
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      flight[bank] = room[bank];
    end
  endtask

  // ===========================================================================
  // Configuration program
  // ===========================================================================
  // Byte addresses of the registers the program uses
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_INFLIGHT = 12'h01C;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_COMMIT_CRC = 12'h02C;
  localparam logic [11:0] ADDR_COMMIT_CTRL = 12'h030;
  localparam logic [11:0] ADDR_CHECK_CTRL = 12'h034;
  localparam logic [11:0] ADDR_CHECK_STATUS = 12'h038;
  localparam logic [11:0] ADDR_CHECK_CRC = 12'h03C;
  localparam logic [11:0] ADDR_DATA0 = 12'h040;
  localparam logic [11:0] ADDR_CMD = 12'h070;

  localparam int STATUS_COMMIT_DONE = 1;
  localparam int CHECK_BUSY = 0;
  localparam int CHECK_DONE = 1;
  localparam int COMMIT_STROBE = 8;
  localparam int CMD_BANK = 2;
  localparam int CMD_WRITE = 3;
  localparam int CMD_INDEX = 4 + STEP_BITS;
  localparam int PROGRAM_ODDS = 400;

  // A replacement waits for the shadow bank to drain, clears its port table
  // and checks it, then writes the check CRC, arms and strobes. The other
  // tables read as zero, so a cleared port table passes the check. A revert
  // arms and strobes at once, in a drain too. Between programs the transfers
  // are random.
  typedef enum int {
    PROGRAM_OFF,
    PROGRAM_DRAIN,
    PROGRAM_PORT_DATA,
    PROGRAM_PORT_CMD,
    PROGRAM_CHECK,
    PROGRAM_CHECK_WAIT,
    PROGRAM_CRC_READ,
    PROGRAM_CRC_WRITE,
    PROGRAM_ARM,
    PROGRAM_STROBE
  } program_e;

  program_e                 program_step;
  logic     [PORT_BITS-1:0] program_port;
  logic     [          1:0] program_action;
  logic     [ CRC_BITS-1:0] program_crc;
  bit                       program_local;
  longint                   programs;
  longint                   epoch_steps;

  // One APB transfer at a time, held until ready
  logic                     apb_done;
  logic     [         31:0] apb_rdata;
  logic                     apb_error;

  always_ff @(posedge clk) begin
    apb_done <= psel && penable && u_fv_cfg.pready;
    if (psel && penable && u_fv_cfg.pready) begin
      apb_rdata <= u_fv_cfg.prdata;
      apb_error <= u_fv_cfg.pslverr;
    end
  end

  task automatic start_apb(input logic write, input logic [11:0] addr, input logic [31:0] data);
    psel   = 1'b1;
    pwrite = write;
    paddr  = addr;
    pwdata = data;
    pstrb  = 4'hF;
  endtask

  task automatic start_program_transfer();
    logic [31:0] command;
    case (program_step)
      PROGRAM_DRAIN:      start_apb(1'b0, ADDR_STATUS, '0);
      PROGRAM_PORT_DATA:  start_apb(1'b1, ADDR_DATA0, '0);
      PROGRAM_PORT_CMD: begin
        command                       = '0;
        command[1:0]                  = TBL_PORT;
        command[CMD_BANK]             = !u_fv_cfg.epoch[0];
        command[CMD_WRITE]            = 1'b1;
        command[CMD_INDEX+:PORT_BITS] = program_port;
        start_apb(1'b1, ADDR_CMD, command);
      end
      PROGRAM_CHECK:      start_apb(1'b1, ADDR_CHECK_CTRL, 32'd1);
      PROGRAM_CHECK_WAIT: start_apb(1'b0, ADDR_CHECK_STATUS, '0);
      PROGRAM_CRC_READ:   start_apb(1'b0, ADDR_CHECK_CRC, '0);
      PROGRAM_CRC_WRITE:  start_apb(1'b1, ADDR_COMMIT_CRC, 32'(program_crc));
      PROGRAM_ARM:        start_apb(1'b1, ADDR_COMMIT_CTRL, 32'(program_action));
      default:            start_apb(1'b1, ADDR_COMMIT_CTRL, 32'(1) << COMMIT_STROBE);
    endcase
  endtask

  // A refused step sends the program back to the drain wait
  task automatic advance_program();
    case (program_step)
      PROGRAM_DRAIN: begin
        if (apb_rdata[STATUS_COMMIT_DONE]) begin
          program_step = PROGRAM_PORT_DATA;
        end
      end
      PROGRAM_PORT_DATA: program_step = PROGRAM_PORT_CMD;
      PROGRAM_PORT_CMD: begin
        if (apb_error) begin
          program_step = PROGRAM_DRAIN;
        end else if (int'(program_port) == PORT_COUNT - 1) begin
          program_step = PROGRAM_CHECK;
        end else begin
          program_port = program_port + 1'b1;
          program_step = PROGRAM_PORT_DATA;
        end
      end
      PROGRAM_CHECK: program_step = apb_error ? PROGRAM_DRAIN : PROGRAM_CHECK_WAIT;
      PROGRAM_CHECK_WAIT: begin
        if (apb_rdata[CHECK_DONE] && !apb_rdata[CHECK_BUSY]) begin
          program_step = PROGRAM_CRC_READ;
        end
      end
      PROGRAM_CRC_READ: begin
        program_crc  = apb_rdata[CRC_BITS-1:0];
        program_step = PROGRAM_CRC_WRITE;
      end
      PROGRAM_CRC_WRITE: program_step = PROGRAM_ARM;
      // Without a local strobe the armed action waits for i_commit
      PROGRAM_ARM: program_step = program_local ? PROGRAM_STROBE : PROGRAM_OFF;
      default: program_step = PROGRAM_OFF;
    endcase
  endtask

  task automatic drive_apb();
    if (psel && penable && apb_done) begin
      psel    = 1'b0;
      penable = 1'b0;
      if (program_step != PROGRAM_OFF) begin
        advance_program();
      end
    end else if (psel && !penable) begin
      penable = 1'b1;
    end else if (!psel && (program_step != PROGRAM_OFF)) begin
      start_program_transfer();
    end else if (!psel && ($urandom_range(0, PROGRAM_ODDS - 1) == 0)) begin
      program_action = ($urandom_range(0, 3) == 0) ? CACT_REVERT : CACT_COMMIT;
      program_step   = (program_action == CACT_REVERT) ? PROGRAM_ARM : PROGRAM_DRAIN;
      program_port   = '0;
      program_local  = $urandom_range(0, 1) != 0;
      programs++;
    end else if (!psel && ($urandom_range(0, 3) == 0)) begin
      psel   = 1'b1;
      pwrite = $urandom_range(0, 1) != 0;
      pstrb  = 4'hF;
      pwdata = $urandom();
      case ($urandom_range(
          0, 3
      ))
        0:       paddr = ADDR_INFLIGHT;
        1:       paddr = ADDR_CMD;
        2:       paddr = ADDR_CTRL;
        default: paddr = ADDR_DATA0;
      endcase
      // Leave parsing off so that table commands can be accepted
      if (paddr == ADDR_CTRL) begin
        pwdata[0] = 1'b0;
      end
      if (pwrite && (paddr == ADDR_CMD)) begin
        cmd_writes++;
      end
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    int seed;
    int phase_left;
    bit starting;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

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
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    commit         = 1'b0;
    flight_inc     = '0;
    flight_dec     = '0;
    exit_valid     = '0;
    exit_bank      = '0;
    flight         = '{0, 0};
    lag            = '{0, 0};
    lag_active     = 1'b0;
    starting       = 1'b1;
    phase_left     = 0;
    wf_writes      = 0;
    wf_drops       = 0;
    out_sent       = 0;
    out_drops      = 0;
    out_drop_pairs = 0;
    cmd_writes     = 0;
    program_step   = PROGRAM_OFF;
    program_port   = '0;
    program_action = CACT_NONE;
    program_crc    = '0;
    program_local  = 1'b0;
    programs       = 0;
    epoch_steps    = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      follow_lag();
      if ((cycle < 4) || ((cycle >= RESET_AT) && (cycle < RESET_AT + 3))) begin
        rst_n = 1'b0;
        wf_seq = '1;
        out_turn = 1'b0;
        out_seq = '0;
        flight = '{0, 0};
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
      drive_apb();
      commit = $urandom_range(0, 63) == 0;
      if (rst_n) begin
        drive_wfifo();
        drive_out();
        drive_flight(starting);
      end else begin
        wf_valid      = '0;
        out_ctx_valid = '0;
        flight_inc    = '0;
        flight_dec    = '0;
        exit_valid    = '0;
      end

      // Event counts, the checks themselves sit in the harnesses
      #1;
      if (rst_n) begin
        wf_writes = wf_writes + longint'($countones(wf_valid));
        wf_drops  = wf_drops + longint'(g_wfifo[0].u_fv.drop_count);
        out_sent  = out_sent + longint'($countones(out_ctx_valid));
        out_drops = out_drops + longint'(g_out[0].u_fv.drop);
        if (g_out[0].u_fv.drop == 2'd2) begin
          out_drop_pairs++;
        end
        epoch_steps = epoch_steps + longint'(u_fv_cfg.strobe_accept);
      end
    end

    $display("wfifo: %0d writes, %0d dropped; out: %0d sent, %0d dropped, %0d pair drops",
             wf_writes, wf_drops, out_sent, out_drops, out_drop_pairs);
    $display("cfg: %0d CMD writes, %0d programs, %0d accepted strobes", cmd_writes, programs,
             epoch_steps);
    if ((wf_drops == 0) || (out_drop_pairs == 0)) begin
      $display("TEST FAILED: no drop seen");
      $fatal(1);
    end
    if (epoch_steps == 0) begin
      $display("TEST FAILED: the epoch never stepped");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
