// =============================================================================
// fv_nwl_rx_commit.sv : Receive and commit under test, with stamp lag checks
// =============================================================================

module fv_nwl_rx_commit
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Cycles left out of the stamp lag checks
    input logic i_skip,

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

    input logic                          i_commit,
    input logic                          i_local_strobe,
    input logic                          i_arm_write,
    input logic           [         1:0] i_arm_action,
    input logic                          i_crc_write,
    input logic           [CRC_BITS-1:0] i_crc_wdata,
    input logic           [CRC_BITS-1:0] i_crc_mask,
    input logic                          i_access_busy,
    input logic                          i_bank_write,
    input logic                          i_bank_write_sel,
    input logic                          i_check_finish,
    input nwl_check_res_t                i_check_result,

    output logic     [           1:0]      o_win_valid,
    output nwl_win_t [           1:0]      o_win,
    output logic     [BANK_COUNT-1:0][2:0] o_inflight_inc,
    output logic     [BANK_COUNT-1:0][2:0] o_inflight_dec,

    output logic                                             o_active,
    output logic [BANK_COUNT-1:0][$clog2(STAMP_LAG + 1)-1:0] o_lag,
    output logic [BANK_COUNT-1:0]                            o_in_use,
    output logic [BANK_COUNT-1:0]                            o_beat_bank_use
);

  localparam int LAG_BITS = $clog2(STAMP_LAG + 1);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  // Exits are free inputs. fv_nwl_front bounds them by its count of the
  // packets in the steps.
  logic               [EPOCH_BITS-1:0]                    epoch;
  nwl_rx_evt_t                                            rx_evt;
  logic               [  SEQ_BITS-1:0]                    next_seq;

  logic                                                   accept;
  logic                                                   refuse;
  logic                                                   accept_commit;
  logic                                                   accept_revert;
  nwl_bank_status_t                                       bank_status;
  logic                                                   active_committed;
  logic                                                   commit_done;
  logic                                                   drain_done;
  logic               [           1:0]                    action;
  logic               [  CRC_BITS-1:0]                    commit_crc;
  nwl_commit_status_t                                     commit_status;
  logic               [  SEQ_BITS-1:0]                    commit_seq;
  logic               [BANK_COUNT-1:0][INFLIGHT_BITS-1:0] inflight;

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
      .o_win_valid   (o_win_valid),
      .o_win         (o_win),
      .o_inflight_inc(o_inflight_inc),
      .o_inflight_dec(o_inflight_dec),
      .o_evt         (rx_evt),
      .o_next_seq    (next_seq)
  );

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
      .i_inflight_inc    (o_inflight_inc),
      .i_inflight_dec    (o_inflight_dec),
      .i_exit_valid      (i_exit_valid),
      .i_exit_bank       (i_exit_bank),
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
  assign unused_outputs = ^{rx_evt, accept, refuse, accept_commit, accept_revert, bank_status,
                            active_committed, commit_done, drain_done, action, commit_crc,
                            commit_status, commit_seq, inflight};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Bank use
  // ===========================================================================
  logic                                active;
  logic [BANK_COUNT-1:0][LAG_BITS-1:0] lag;
  logic [BANK_COUNT-1:0]               in_use;
  logic [BANK_COUNT-1:0]               beat_bank_use;

  assign active = epoch[0];
  assign lag    = u_commit.lag_r;
  assign in_use = u_commit.in_use_r;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      beat_bank_use[bank] = (u_rx.beat_valid_r != '0) && (u_rx.beat_epoch_r[0] == 1'(bank));
    end
  end

  assign o_active        = active;
  assign o_lag           = lag;
  assign o_in_use        = in_use;
  assign o_beat_bank_use = beat_bank_use;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Starts not yet counted are covered by the stamp lag, and bank use is as
  // nwl_commit computes it
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    a_lag_beat :
    assert property (@(posedge i_clk) i_skip || !beat_bank_use[bank]
                     || (lag[bank] == LAG_BITS'(STAMP_LAG)));

    a_lag_output :
    assert property (@(posedge i_clk) i_skip || (u_rx.inflight_inc_r[bank] == '0)
                     || (lag[bank] >= LAG_BITS'(STAMP_LAG - 2)));

    a_in_use :
    assert property (@(posedge i_clk) i_skip || (in_use[bank] == ((active == 1'(bank))
                     || (lag[bank] != '0) || (u_commit.inflight_r[bank] != '0))));
  end

`ifdef FORMAL
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_bound
    f_lag_capture :
    assert property (@(posedge i_clk) i_skip || (u_rx.cap_inc_r[bank] == '0)
                     || (lag[bank] >= LAG_BITS'(STAMP_LAG - 1)));

    f_lag_range :
    assert property (@(posedge i_clk) i_skip || (lag[bank] <= LAG_BITS'(STAMP_LAG)));
  end
`endif

endmodule
