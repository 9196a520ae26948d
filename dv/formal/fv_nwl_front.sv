// =============================================================================
// fv_nwl_front.sv : Formal harness for in-flight counts up to dispatch
// =============================================================================

module fv_nwl_front
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [SEG_COUNT-1:0]                 i_seg_valid,
    input logic [SEG_COUNT-1:0]                 i_seg_start,
    input logic [SEG_COUNT-1:0]                 i_seg_end,
    input logic [SEG_COUNT-1:0][EMPTY_BITS-1:0] i_seg_empty,
    input logic [SEG_COUNT-1:0]                 i_seg_error,
    input logic [SEG_COUNT-1:0][ PORT_BITS-1:0] i_seg_port,
    input logic [SEG_COUNT-1:0][  SEG_BITS-1:0] i_seg_data,
    input logic                                 i_prog_ok,

    input logic [ENGINE_COUNT-1:0] i_exit_valid,
    input logic [ENGINE_COUNT-1:0] i_exit_bank,

    input logic                 i_commit,
    input logic                 i_local_strobe,
    input logic                 i_arm_write,
    input logic [          1:0] i_arm_action,
    input logic                 i_crc_write,
    input logic [ CRC_BITS-1:0] i_crc_wdata,
    input logic [ CRC_BITS-1:0] i_crc_mask,
    input logic                 i_access_busy,
    input logic                 i_bank_write,
    input logic                 i_bank_write_sel,
    input logic                 i_check_finish,
    input nwl_check_res_t       i_check_result
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int LANES = 2;
  localparam int SUM_BITS = INFLIGHT_BITS + 3;
  localparam int STEPS_HELD_MAX = ENGINE_COUNT * (STEP_CYCLES * STEP_COUNT + 1);
  localparam int LAG_BITS = $clog2(STAMP_LAG + 1);
  localparam int FIFO_PTR_BITS = $clog2(WFIFO_SLOTS);
  localparam int FIFO_COUNT_BITS = $clog2(WFIFO_DEPTH + 1);
  localparam int FIFO_ROWS = WFIFO_SLOTS / WFIFO_BANKS;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic            [EPOCH_BITS-1:0]                   epoch;
  logic            [         1:0]                     win_valid;
  nwl_win_t        [         1:0]                     win;
  logic            [BANK_COUNT-1:0][2:0]              inflight_inc;
  logic            [BANK_COUNT-1:0][2:0]              inflight_dec;
  nwl_rx_evt_t                                        rx_evt;
  logic            [  SEQ_BITS-1:0]                   next_seq;

  logic            [ENGINE_COUNT-1:0]                    exit_valid;
  logic            [ENGINE_COUNT-1:0]                    exit_bank;

  logic                                               accept;
  logic                                               refuse;
  nwl_bank_status_t                                   bank_status;
  logic                                               active_committed;
  logic                                               commit_done;
  logic                                               drain_done;
  logic            [         1:0]                     action;
  logic            [  CRC_BITS-1:0]                   commit_crc;
  nwl_commit_status_t                                 commit_status;
  logic            [  SEQ_BITS-1:0]                   commit_seq;
  logic            [BANK_COUNT-1:0][INFLIGHT_BITS-1:0] inflight;

  nwl_rx u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_seg_valid   (i_seg_valid),
      .i_seg_start   (i_seg_start),
      .i_seg_end     (i_seg_end),
      .i_seg_empty   (i_seg_empty),
      .i_seg_error   (i_seg_error),
      .i_seg_port    (i_seg_port),
      .i_seg_data    (i_seg_data),
      .i_epoch       (epoch),
      .i_prog_ok     (i_prog_ok),
      .o_win_valid   (win_valid),
      .o_win         (win),
      .o_inflight_inc(inflight_inc),
      .o_inflight_dec(inflight_dec),
      .o_evt         (rx_evt),
      .o_next_seq    (next_seq)
  );

  // The packets from dispatch to the exit are counted by steps_r, which
  // fv_nwl_back proves equal to the contexts in dispatch and the steps
  always_comb begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      exit_valid[engine] = i_exit_valid[engine];
      exit_bank[engine]  = i_exit_bank[engine];
    end
  end

  nwl_commit u_commit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_commit          (i_commit),
      .i_local_strobe    (i_local_strobe),
      .i_arm_write       (i_arm_write),
      .i_arm_action      (i_arm_action),
      .i_crc_write       (i_crc_write),
      .i_crc_wdata       (i_crc_wdata),
      .i_crc_mask        (i_crc_mask),
      .i_access_busy     (i_access_busy),
      .o_accept          (accept),
      .o_refuse          (refuse),
      .i_bank_write      (i_bank_write),
      .i_bank_write_sel  (i_bank_write_sel),
      .i_check_finish    (i_check_finish),
      .i_check_result    (i_check_result),
      .i_inflight_inc    (inflight_inc),
      .i_inflight_dec    (inflight_dec),
      .i_exit_valid      (exit_valid),
      .i_exit_bank       (exit_bank),
      .i_next_seq        (next_seq),
      .o_epoch           (epoch),
      .o_bank_status     (bank_status),
      .o_active_committed(active_committed),
      .o_commit_done     (commit_done),
      .o_drain_done      (drain_done),
      .o_action          (action),
      .o_commit_crc      (commit_crc),
      .o_status          (commit_status),
      .o_commit_seq      (commit_seq),
      .o_inflight        (inflight)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{rx_evt, accept, refuse, bank_status, active_committed,
                            commit_done, drain_done, action, commit_crc, commit_status, commit_seq,
                            inflight};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Packets past the window FIFO
  // ===========================================================================
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_r;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_in;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      steps_in[bank] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        steps_in[bank] = steps_in[bank]
                       + SUM_BITS'(win_valid[lane] && (win[lane].epoch[0] == 1'(bank)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
    end else begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        steps_r[bank] <= steps_r[bank] + steps_in[bank] - SUM_BITS'(u_commit.exit_count[bank]);
      end
    end
  end

  // ===========================================================================
  // Window FIFO entries
  // ===========================================================================
  // Slot s is bank s mod 4, row s / 4. The slots from the read pointer on
  // hold the entries.
  logic [  FIFO_PTR_BITS-1:0]                fifo_rd_ptr;
  logic [  FIFO_PTR_BITS-1:0]                fifo_wr_ptr;
  logic [FIFO_COUNT_BITS-1:0]                fifo_count;
  logic [    WFIFO_SLOTS-1:0]                fifo_valid;
  logic [    WFIFO_SLOTS-1:0]                fifo_bank;

  assign fifo_rd_ptr = u_rx.u_wfifo.rd_ptr_r;
  assign fifo_wr_ptr = u_rx.u_wfifo.wr_ptr_r;
  assign fifo_count  = u_rx.u_wfifo.count_r;

  for (genvar bank = 0; bank < WFIFO_BANKS; bank++) begin : g_fifo_bank
    for (genvar row = 0; row < FIFO_ROWS; row++) begin : g_fifo_row
      localparam logic [FIFO_PTR_BITS-1:0] SLOT = FIFO_PTR_BITS'(row * WFIFO_BANKS + bank);
      /* verilator lint_off UNUSEDSIGNAL */
      nwl_win_t                 word;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [FIFO_PTR_BITS-1:0] offset;
      assign word   = nwl_win_t'(u_rx.u_wfifo.g_bank[bank].u_ram.mem_r[row]);
      assign offset = SLOT - fifo_rd_ptr;
      assign fifo_valid[SLOT] = FIFO_PTR_BITS'(fifo_count) > offset;
      assign fifo_bank[SLOT]  = word.epoch[0];
    end
  end

  // ===========================================================================
  // Packets of each bank, stamping to exit
  // ===========================================================================
  // Counted from the capture register, where the stamped starts of a beat are
  // first counted, to the output register of the last step. The starts still
  // in the input register are covered by the stamp lag instead.
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] counted;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_rx;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_fifo;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_steps;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      held_rx[bank] = SUM_BITS'(u_rx.pend_r && (u_rx.pend_stamp_r.epoch[0] == 1'(bank)));
      for (int lane = 0; lane < MAX_STARTS; lane++) begin
        held_rx[bank] = held_rx[bank] + SUM_BITS'(u_rx.cap_valid_r[lane]
                        && (u_rx.cap_stamp_r[lane].epoch[0] == 1'(bank)));
      end

      held_fifo[bank] = '0;
      for (int slot = 0; slot < WFIFO_SLOTS; slot++) begin
        held_fifo[bank] = held_fifo[bank]
                        + SUM_BITS'(fifo_valid[slot] && (fifo_bank[slot] == 1'(bank)));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        held_fifo[bank] = held_fifo[bank]
                        + SUM_BITS'(win_valid[lane] && (win[lane].epoch[0] == 1'(bank)));
      end

      held_steps[bank] = steps_r[bank];

      held[bank] = held_rx[bank] + held_fifo[bank] + held_steps[bank];

      // The count, with the increments and decrements still on their way
      counted[bank] = SUM_BITS'(u_commit.inflight_r[bank])
                    + SUM_BITS'(u_rx.cap_inc_r[bank]) + SUM_BITS'(u_rx.inflight_inc_r[bank])
                    - SUM_BITS'(u_rx.cap_dec_r[bank]) - SUM_BITS'(u_rx.inflight_dec_r[bank]);
    end
  end

  // ===========================================================================
  // Bank use
  // ===========================================================================
  logic                                   active;
  logic [BANK_COUNT-1:0][LAG_BITS-1:0]    lag;
  logic [BANK_COUNT-1:0]                  in_use;
  logic [BANK_COUNT-1:0]                  beat_bank_use;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0]    gain;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0]    loss;

  assign active = epoch[0];
  assign lag    = u_commit.lag_r;
  assign in_use = u_commit.in_use_r;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      beat_bank_use[bank] = (u_rx.beat_valid_r != '0) && (u_rx.beat_epoch_r[0] == 1'(bank));
      gain[bank] = SUM_BITS'(u_commit.inflight_r[bank]) + SUM_BITS'(inflight_inc[bank]);
      loss[bank] = SUM_BITS'(inflight_dec[bank]) + SUM_BITS'(u_commit.exit_count[bank]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  f_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Exits and the count past the window FIFO as fv_nwl_back guarantees them,
  // with the bound of all twelve steps
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_exit_input
    f_exit_held :
    assume property (@(posedge i_clk) SUM_BITS'(u_commit.exit_count[bank]) <= steps_r[bank]);

    f_steps_bound :
    assume property (@(posedge i_clk) steps_r[bank] <= SUM_BITS'(STEPS_HELD_MAX));
  end

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    // The count of a bank equals its packets between stamping and exit
    f_exact :
    assert property (@(posedge i_clk) !i_rst_n || (counted[bank] == held[bank]));

    f_no_underflow :
    assert property (@(posedge i_clk) !i_rst_n || (gain[bank] >= loss[bank]));

    // Starts not yet counted are covered by the stamp lag
    f_lag_beat :
    assert property (@(posedge i_clk) !i_rst_n || !beat_bank_use[bank]
                     || (lag[bank] == LAG_BITS'(STAMP_LAG)));

    f_lag_capture :
    assert property (@(posedge i_clk) !i_rst_n || (u_rx.cap_inc_r[bank] == '0)
                     || (lag[bank] >= LAG_BITS'(STAMP_LAG - 1)));

    f_lag_output :
    assert property (@(posedge i_clk) !i_rst_n || (u_rx.inflight_inc_r[bank] == '0)
                     || (lag[bank] >= LAG_BITS'(STAMP_LAG - 2)));

    f_surplus_counted :
    assert property (@(posedge i_clk) !i_rst_n || (u_rx.cap_dec_r[bank] <= u_rx.cap_inc_r[bank]));

    // The starts counted in the capture register are still held there
    f_capture_held :
    assert property (@(posedge i_clk) !i_rst_n || (SUM_BITS'(u_rx.cap_inc_r[bank])
                     <= SUM_BITS'(u_rx.cap_dec_r[bank]) + held_rx[bank]));

    // A bank out of use has no packet anywhere from the input register on
    f_free_empty :
    assert property (@(posedge i_clk) !i_rst_n || in_use[bank]
                     || ((held[bank] == '0) && !beat_bank_use[bank]));

    // In use as nwl_commit computes it
    f_in_use :
    assert property (@(posedge i_clk) !i_rst_n || (in_use[bank] == ((active == 1'(bank))
                     || (lag[bank] != '0) || (u_commit.inflight_r[bank] != '0))));

    f_lag_range :
    assert property (@(posedge i_clk) !i_rst_n || (lag[bank] <= LAG_BITS'(STAMP_LAG)));
  end

  // Receive bookkeeping: one bank per beat, at most four stamped and one
  // surplus, capture lanes from lane 0 up
  f_capture_lanes :
  assert property (@(posedge i_clk) !i_rst_n
                   || (((u_rx.cap_valid_r + 1'b1) & u_rx.cap_valid_r) == '0));

  f_capture_counts :
  assert property (@(posedge i_clk) !i_rst_n || (((u_rx.cap_inc_r[0] == '0)
                   || (u_rx.cap_inc_r[1] == '0)) && ((u_rx.inflight_inc_r[0] == '0)
                   || (u_rx.inflight_inc_r[1] == '0))));

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_count_range
    f_count_range :
    assert property (@(posedge i_clk) !i_rst_n
                     || ((u_rx.cap_inc_r[bank] <= 3'(MAX_STARTS))
                         && (u_rx.inflight_inc_r[bank] <= 3'(MAX_STARTS))
                         && (u_rx.cap_dec_r[bank] <= 3'd1)));
  end

  // Window FIFO bookkeeping
  f_fifo_pointers :
  assert property (@(posedge i_clk) !i_rst_n || ((fifo_count <= FIFO_COUNT_BITS'(WFIFO_DEPTH))
                   && (fifo_wr_ptr == fifo_rd_ptr + FIFO_PTR_BITS'(fifo_count))));

  f_fifo_read_lanes :
  assert property (@(posedge i_clk) !i_rst_n || !win_valid[1] || win_valid[0]);

  // Reach
  c_drain :
  cover property (@(posedge i_clk) i_rst_n && !in_use[0] && (lag[1] != '0) && (held[0] == '0)
                  && (held[1] != '0));

  c_two_banks :
  cover property (@(posedge i_clk) i_rst_n && (held_fifo[0] != '0) && (held_fifo[1] != '0));
`else
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_exit_input
    a_exit_held :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      SUM_BITS'(u_commit.exit_count[bank]) <= steps_r[bank]);

    a_steps_bound :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      steps_r[bank] <= SUM_BITS'(STEPS_HELD_MAX));
  end

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    a_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) counted[bank] == held[bank]);

    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gain[bank] >= loss[bank]);

    a_lag_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_bank_use[bank] |-> (lag[bank] == LAG_BITS'(STAMP_LAG)));

    a_lag_output :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_rx.inflight_inc_r[bank] != '0) |-> (lag[bank] >= LAG_BITS'(STAMP_LAG - 2)));

    a_free_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !in_use[bank] |-> ((held[bank] == '0) && !beat_bank_use[bank]));

    a_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use[bank] == ((active == 1'(bank))
      || (lag[bank] != '0) || (u_commit.inflight_r[bank] != '0)));
  end

  a_fifo_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fifo_count <= FIFO_COUNT_BITS'(WFIFO_DEPTH))
    && (fifo_wr_ptr == fifo_rd_ptr + FIFO_PTR_BITS'(fifo_count)));
`endif

endmodule
