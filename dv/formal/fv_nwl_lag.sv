// =============================================================================
// fv_nwl_lag.sv : Formal harness for the stamp lag of counted starts
// =============================================================================

module fv_nwl_lag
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
  localparam int LAG_BITS = $clog2(STAMP_LAG + 1);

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
  logic                                               accept_commit;
  logic                                               accept_revert;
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

  // Exits are free, since only the stamp lag is checked here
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
      .o_accept_commit   (accept_commit),
      .o_accept_revert   (accept_revert),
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
  assign unused_outputs = ^{win_valid, win, rx_evt, accept, refuse, accept_commit, accept_revert,
                            bank_status, active_committed, commit_done, drain_done, action,
                            commit_crc, commit_status, commit_seq, inflight};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Bank use
  // ===========================================================================
  logic                                   active;
  logic [BANK_COUNT-1:0][LAG_BITS-1:0]    lag;
  logic [BANK_COUNT-1:0]                  in_use;
  logic [BANK_COUNT-1:0]                  beat_bank_use;

  assign active = epoch[0];
  assign lag    = u_commit.lag_r;
  assign in_use = u_commit.in_use_r;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      beat_bank_use[bank] = (u_rx.beat_valid_r != '0) && (u_rx.beat_epoch_r[0] == 1'(bank));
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

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    // Starts not yet counted are covered by the stamp lag. The checks read
    // registers only, so they hold in reset cycles too, the power-up cycle
    // aside.
    f_lag_beat :
    assert property (@(posedge i_clk) init_r || !beat_bank_use[bank]
                     || (lag[bank] == LAG_BITS'(STAMP_LAG)));

    f_lag_capture :
    assert property (@(posedge i_clk) init_r || (u_rx.cap_inc_r[bank] == '0)
                     || (lag[bank] >= LAG_BITS'(STAMP_LAG - 1)));

    f_lag_output :
    assert property (@(posedge i_clk) init_r || (u_rx.inflight_inc_r[bank] == '0)
                     || (lag[bank] >= LAG_BITS'(STAMP_LAG - 2)));

    f_lag_range :
    assert property (@(posedge i_clk) init_r || (lag[bank] <= LAG_BITS'(STAMP_LAG)));

    f_in_use :
    assert property (@(posedge i_clk) init_r || (in_use[bank] == ((active == 1'(bank))
                     || (lag[bank] != '0) || (u_commit.inflight_r[bank] != '0))));
  end

  c_lag_output :
  cover property (@(posedge i_clk) i_rst_n && (u_rx.inflight_inc_r[0] != '0) && (active != 1'b0));

  c_reset_output :
  cover property (@(posedge i_clk) !init_r && !i_rst_n && (u_rx.inflight_inc_r[0] != '0)
                  && (active != 1'b0));
`else
  // The power-up cycle has no defined state, so a flag that starts high
  // leaves it out
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    a_lag_beat :
    assert property (@(posedge i_clk) init_r || !beat_bank_use[bank]
                     || (lag[bank] == LAG_BITS'(STAMP_LAG)));

    a_lag_output :
    assert property (@(posedge i_clk) init_r || (u_rx.inflight_inc_r[bank] == '0)
                     || (lag[bank] >= LAG_BITS'(STAMP_LAG - 2)));

    a_in_use :
    assert property (@(posedge i_clk) init_r || (in_use[bank] == ((active == 1'(bank))
                     || (lag[bank] != '0) || (u_commit.inflight_r[bank] != '0))));
  end
`endif

endmodule
