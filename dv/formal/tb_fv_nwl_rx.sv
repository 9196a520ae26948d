// =============================================================================
// tb_fv_nwl_rx.sv : Random simulation of the receive harnesses
// =============================================================================

module tb_fv_nwl_rx;
  import nwl_pkg::*, tb_fv_nwl_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int CYCLES = 100000;
  localparam int RESET_CYCLES = 3;
  localparam int PERIOD_MIN = 600;
  localparam int PERIOD_MAX = 2500;
  localparam int TRACK_MAX = 200;
  localparam int LAG_EXIT_DELAY = 4;
  localparam int LAG_BACK_MAX = 6;
  localparam int DRAIN_LIMIT = 256;

  // Reset is applied at random times so that numbering restarts often
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Stamp and contract stimulus
  // ===========================================================================
  // The stamp and lag buses break the traffic contract at times, the
  // contract bus keeps it at its edge
  logic [ SEG_COUNT-1:0]                 st_valid;
  logic [ SEG_COUNT-1:0]                 st_start;
  logic [ SEG_COUNT-1:0]                 st_end;
  logic [ SEG_COUNT-1:0][EMPTY_BITS-1:0] st_empty;
  logic [ SEG_COUNT-1:0]                 st_error;
  logic [ SEG_COUNT-1:0][ PORT_BITS-1:0] st_port;
  logic [ SEG_COUNT-1:0][  SEG_BITS-1:0] st_data;
  logic [EPOCH_BITS-1:0]                 st_epoch;
  logic                                  st_prog_ok;
  logic [  SEQ_BITS-1:0]                 st_track;

  tb_fv_nwl_bus #(
      .CONTRACT(1'b0)
  ) u_bus_stamp (
      .o_seg_valid(st_valid),
      .o_seg_start(st_start),
      .o_seg_end  (st_end),
      .o_seg_empty(st_empty),
      .o_seg_error(st_error),
      .o_seg_port (st_port),
      .o_seg_data (st_data)
  );

  fv_nwl_stamp u_fv_stamp (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_seg_valid(st_valid),
      .i_seg_start(st_start),
      .i_seg_end  (st_end),
      .i_seg_empty(st_empty),
      .i_seg_error(st_error),
      .i_seg_port (st_port),
      .i_seg_data (st_data),
      .i_epoch    (st_epoch),
      .i_prog_ok  (st_prog_ok),
      .i_track    (st_track)
  );

  logic [ SEG_COUNT-1:0]                 ct_valid;
  logic [ SEG_COUNT-1:0]                 ct_start;
  logic [ SEG_COUNT-1:0]                 ct_end;
  logic [ SEG_COUNT-1:0][EMPTY_BITS-1:0] ct_empty;
  logic [ SEG_COUNT-1:0]                 ct_error;
  logic [ SEG_COUNT-1:0][ PORT_BITS-1:0] ct_port;
  logic [ SEG_COUNT-1:0][  SEG_BITS-1:0] ct_data;
  logic [EPOCH_BITS-1:0]                 ct_epoch;
  logic                                  ct_prog_ok;

  tb_fv_nwl_bus #(
      .CONTRACT(1'b1)
  ) u_bus_contract (
      .o_seg_valid(ct_valid),
      .o_seg_start(ct_start),
      .o_seg_end  (ct_end),
      .o_seg_empty(ct_empty),
      .o_seg_error(ct_error),
      .o_seg_port (ct_port),
      .o_seg_data (ct_data)
  );

  fv_nwl_contract u_fv_contract (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_seg_valid(ct_valid),
      .i_seg_start(ct_start),
      .i_seg_end  (ct_end),
      .i_seg_empty(ct_empty),
      .i_seg_error(ct_error),
      .i_seg_port (ct_port),
      .i_seg_data (ct_data),
      .i_epoch    (ct_epoch),
      .i_prog_ok  (ct_prog_ok)
  );

  // The stamp epoch changes in half the cycles, so that a stamp taken from
  // the wrong cycle shows. The contract epoch steps now and then.
  task automatic drive_epochs();
    if ($urandom_range(0, 1) == 0) begin
      st_epoch = ($urandom_range(0, 3) == 0) ? EPOCH_BITS'($urandom()) : st_epoch + 1'b1;
    end
    if ($urandom_range(0, 15) == 0) begin
      ct_epoch = ct_epoch + 1'b1;
    end
    st_prog_ok = $urandom_range(0, 7) != 0;
    ct_prog_ok = $urandom_range(0, 7) != 0;
  endtask

  // ===========================================================================
  // Stamp lag stimulus
  // ===========================================================================
  logic           [   SEG_COUNT-1:0]                 lg_valid;
  logic           [   SEG_COUNT-1:0]                 lg_start;
  logic           [   SEG_COUNT-1:0]                 lg_end;
  logic           [   SEG_COUNT-1:0][EMPTY_BITS-1:0] lg_empty;
  logic           [   SEG_COUNT-1:0]                 lg_error;
  logic           [   SEG_COUNT-1:0][ PORT_BITS-1:0] lg_port;
  logic           [   SEG_COUNT-1:0][  SEG_BITS-1:0] lg_data;
  logic                                              lg_prog_ok;
  logic           [ENGINE_COUNT-1:0]                 lg_exit_valid;
  logic           [ENGINE_COUNT-1:0]                 lg_exit_bank;
  logic                                              lg_commit;
  logic                                              lg_local_strobe;
  logic                                              lg_arm_write;
  logic           [             1:0]                 lg_arm_action;
  logic                                              lg_crc_write;
  logic           [    CRC_BITS-1:0]                 lg_crc_wdata;
  logic           [    CRC_BITS-1:0]                 lg_crc_mask;
  logic                                              lg_access_busy;
  logic                                              lg_bank_write;
  logic                                              lg_bank_write_sel;
  logic                                              lg_check_finish;
  nwl_check_res_t                                    lg_check_result;

  tb_fv_nwl_bus #(
      .CONTRACT(1'b0)
  ) u_bus_lag (
      .o_seg_valid(lg_valid),
      .o_seg_start(lg_start),
      .o_seg_end  (lg_end),
      .o_seg_empty(lg_empty),
      .o_seg_error(lg_error),
      .o_seg_port (lg_port),
      .o_seg_data (lg_data)
  );

  fv_nwl_lag u_fv_lag (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_seg_valid     (lg_valid),
      .i_seg_start     (lg_start),
      .i_seg_end       (lg_end),
      .i_seg_empty     (lg_empty),
      .i_seg_error     (lg_error),
      .i_seg_port      (lg_port),
      .i_seg_data      (lg_data),
      .i_prog_ok       (lg_prog_ok),
      .i_exit_valid    (lg_exit_valid),
      .i_exit_bank     (lg_exit_bank),
      .i_commit        (lg_commit),
      .i_local_strobe  (lg_local_strobe),
      .i_arm_write     (lg_arm_write),
      .i_arm_action    (lg_arm_action),
      .i_crc_write     (lg_crc_write),
      .i_crc_wdata     (lg_crc_wdata),
      .i_crc_mask      (lg_crc_mask),
      .i_access_busy   (lg_access_busy),
      .i_bank_write    (lg_bank_write),
      .i_bank_write_sel(lg_bank_write_sel),
      .i_check_finish  (lg_check_finish),
      .i_check_result  (lg_check_result)
  );

  // The commit inputs stand in for nwl_cfg. Check results and CRCs take two
  // values so that strobes are often accepted. A table write names only a
  // bank out of use and keeps the strobes low, as nwl_cfg does, because
  // nwl_commit asserts both.
  task automatic drive_lag_commit();
    lg_commit            = $urandom_range(0, 31) == 0;
    lg_local_strobe      = $urandom_range(0, 31) == 0;
    lg_arm_write         = $urandom_range(0, 7) == 0;
    lg_arm_action        = 2'($urandom_range(0, 3));
    lg_crc_write         = $urandom_range(0, 15) == 0;
    lg_crc_wdata         = CRC_BITS'($urandom_range(0, 1));
    lg_crc_mask          = ($urandom_range(0, 7) == 0) ? CRC_BITS'($urandom()) : '1;
    lg_access_busy       = $urandom_range(0, 7) == 0;
    lg_check_finish      = $urandom_range(0, 15) == 0;
    lg_check_result      = nwl_check_res_t'({$urandom(), $urandom()});
    lg_check_result.crc  = CRC_BITS'($urandom_range(0, 1));
    lg_check_result.pass = $urandom_range(0, 7) != 0;
    lg_bank_write_sel    = 1'($urandom_range(0, 1));
    lg_bank_write        = ($urandom_range(0, 31) == 0) && !u_fv_lag.in_use[lg_bank_write_sel];
    if (lg_bank_write) begin
      lg_commit       = 1'b0;
      lg_local_strobe = 1'b0;
    end
    lg_prog_ok = $urandom_range(0, 7) != 0;
  endtask

  // Windows read from the window FIFO wait LAG_EXIT_DELAY cycles and then
  // leave at a random exit, so that no count falls below zero and every
  // bank drains within the limit that nwl_commit asserts
  int lag_back[BANK_COUNT];
  int lag_pipe[LAG_EXIT_DELAY][BANK_COUNT];

  task automatic follow_lag_exits();
    if (!rst_n) begin
      lag_back = '{0, 0};
      for (int stage = 0; stage < LAG_EXIT_DELAY; stage++) begin
        lag_pipe[stage] = '{0, 0};
      end
      return;
    end
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      lag_back[bank] += lag_pipe[LAG_EXIT_DELAY-1][bank];
    end
    for (int stage = LAG_EXIT_DELAY - 1; stage > 0; stage--) begin
      lag_pipe[stage] = lag_pipe[stage-1];
    end
    lag_pipe[0] = '{0, 0};
    for (int lane = 0; lane < 2; lane++) begin
      nwl_win_t window;
      window = u_fv_lag.win[lane];
      if (u_fv_lag.win_valid[lane]) begin
        lag_pipe[0][window.epoch[0]]++;
      end
    end
  endtask

  // Exits are random while few windows wait and take both engines beyond
  // that, so that the exit rate keeps up with the two reads a cycle
  task automatic drive_lag_exits(input bit reset);
    bit hurry;
    hurry = (lag_back[0] + lag_back[1]) > LAG_BACK_MAX;
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      int bank;
      bank = int'($urandom_range(0, 1));
      if (lag_back[bank] == 0) begin
        bank = 1 - bank;
      end
      lg_exit_bank[engine] = bank[0];
      lg_exit_valid[engine] = !reset && (lag_back[bank] > 0) &&
          (hurry || ($urandom_range(0, 3) != 0));
      if (lg_exit_valid[engine]) begin
        lag_back[bank]--;
      end
    end
  endtask

  // ===========================================================================
  // Event counts
  // ===========================================================================
  // Counted half a cycle before the edge that samples them. The checks
  // themselves sit in the harnesses, and a count of zero fails the run where
  // a check would otherwise have had nothing to look at.
  longint st_windows;
  longint st_pend_cycles;
  longint st_track_windows;
  longint st_track_late;
  longint resets;
  int     ct_deficit_max;
  int     ct_count_max;
  longint lg_strobes;
  longint lg_old_beats;
  longint lg_old_counts;
  longint lg_drain_checks;

  task automatic count_events();
    // Stamps are checked in reset cycles too
    for (int lane = 0; lane < MAX_STARTS; lane++) begin
      nwl_win_t window;
      window = u_fv_stamp.wr_win[lane];
      if (u_fv_stamp.wr_valid[lane]) begin
        st_windows++;
        if (window.seq == st_track) begin
          st_track_windows++;
          if (u_fv_stamp.beat_any && (window.epoch != u_fv_stamp.beat_epoch)) begin
            st_track_late++;
          end
        end
      end
    end
    st_pend_cycles = st_pend_cycles + longint'(u_fv_stamp.pend);

    if (rst_n) begin
      if (int'(u_fv_contract.deficit_r) > ct_deficit_max) begin
        ct_deficit_max = int'(u_fv_contract.deficit_r);
      end
      if (int'(u_fv_contract.win_count) > ct_count_max) begin
        ct_count_max = int'(u_fv_contract.win_count);
      end
      lg_strobes = lg_strobes + longint'(u_fv_lag.u_dut.accept);
      if (int'(u_fv_lag.u_dut.u_commit.quiet_cycles_r) == DRAIN_LIMIT) begin
        lg_drain_checks++;
      end
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        if (u_fv_lag.active != bank[0]) begin
          lg_old_beats  = lg_old_beats + longint'(u_fv_lag.beat_bank_use[bank]);
          lg_old_counts = lg_old_counts + longint'(u_fv_lag.u_dut.u_rx.inflight_inc_r[bank] != '0);
        end
      end
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    int reset_at;
    int reset_left;
    seed_random();

    rst_n = 1'b0;
    u_bus_stamp.start();
    u_bus_contract.start();
    u_bus_lag.start();
    st_epoch   = '0;
    st_prog_ok = 1'b0;
    st_track   = SEQ_BITS'($urandom_range(0, TRACK_MAX));
    ct_epoch   = '0;
    ct_prog_ok = 1'b0;
    lag_back   = '{0, 0};
    for (int stage = 0; stage < LAG_EXIT_DELAY; stage++) begin
      lag_pipe[stage] = '{0, 0};
    end
    drive_lag_commit();
    drive_lag_exits(1'b1);
    reset_at         = 0;
    reset_left       = 0;
    st_windows       = 0;
    st_pend_cycles   = 0;
    st_track_windows = 0;
    st_track_late    = 0;
    resets           = 0;
    ct_deficit_max   = 0;
    ct_count_max     = 0;
    lg_strobes       = 0;
    lg_old_beats     = 0;
    lg_old_counts    = 0;
    lg_drain_checks  = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      follow_lag_exits();

      // One to three reset cycles at random times, starting with the
      // power-up cycle
      if (cycle == reset_at) begin
        reset_left = (cycle == 0) ? RESET_CYCLES : int'($urandom_range(1, RESET_CYCLES));
        reset_at   = cycle + int'($urandom_range(PERIOD_MIN, PERIOD_MAX));
        resets++;
      end
      rst_n = reset_left == 0;
      if (reset_left > 0) begin
        reset_left--;
      end

      u_bus_stamp.drive(!rst_n);
      u_bus_contract.drive(!rst_n);
      u_bus_lag.drive(!rst_n);
      drive_epochs();
      drive_lag_commit();
      drive_lag_exits(!rst_n);

      #1;
      count_events();
    end

    $display("stamp: %0d resets, %0d starts, %0d windows, %0d pending cycles", resets,
             u_bus_stamp.starts, st_windows, st_pend_cycles);
    $display("stamp: track %0d written %0d times, %0d of them after an epoch change", st_track,
             st_track_windows, st_track_late);
    $display("contract: %0d starts in %0d beats, deficit up to %0d, window FIFO up to %0d",
             u_bus_contract.starts, u_bus_contract.beats, ct_deficit_max, ct_count_max);
    $display("lag: %0d starts, %0d accepted strobes, %0d beats and %0d counts of the old bank",
             u_bus_lag.starts, lg_strobes, lg_old_beats, lg_old_counts);
    $display("lag: %0d cycles with the drain check of nwl_commit armed", lg_drain_checks);

    require("stamp windows", st_windows, 1);
    require("stamp pending cycles", st_pend_cycles, 1);
    require("stamp track windows", st_track_windows, 1);
    require("stamp track windows after an epoch change", st_track_late, 1);
    require("contract deficit", longint'(ct_deficit_max), 16);
    require("contract window FIFO level", longint'(ct_count_max), 16);
    require("lag accepted strobes", lg_strobes, 1);
    require("lag old bank beats", lg_old_beats, 1);
    require("lag old bank counts", lg_old_counts, 1);
    require("lag drain checks", lg_drain_checks, 1);
    finish_run();
  end

endmodule
