// =============================================================================
// nwl_commit.sv : Epoch, bank state, strobe and drain
// =============================================================================

module nwl_commit
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_commit,
    input  logic                i_local_strobe,
    input  logic                i_arm_write,
    input  logic [         1:0] i_arm_action,
    input  logic                i_crc_write,
    input  logic [CRC_BITS-1:0] i_crc_wdata,
    input  logic [CRC_BITS-1:0] i_crc_mask,
    input  logic                i_access_busy,
    output logic                o_accept,
    output logic                o_refuse,
    output logic                o_accept_commit,
    output logic                o_accept_revert,

    input logic           i_bank_write,
    input logic           i_bank_write_sel,
    input logic           i_check_finish,
    input nwl_check_res_t i_check_result,

    input logic [  BANK_COUNT-1:0][2:0] i_inflight_inc,
    input logic [  BANK_COUNT-1:0][2:0] i_inflight_dec,
    input logic [ENGINE_COUNT-1:0]      i_exit_valid,
    input logic [ENGINE_COUNT-1:0]      i_exit_bank,
    input logic [    SEQ_BITS-1:0]      i_next_seq,

    output logic               [EPOCH_BITS-1:0]                    o_epoch,
    output nwl_bank_status_t                                       o_bank_status,
    output logic                                                   o_active_committed,
    output logic                                                   o_commit_done,
    output logic                                                   o_drain_done,
    output logic               [           1:0]                    o_action,
    output logic               [  CRC_BITS-1:0]                    o_commit_crc,
    output nwl_commit_status_t                                     o_status,
    output logic               [  SEQ_BITS-1:0]                    o_commit_seq,
    output logic               [BANK_COUNT-1:0][INFLIGHT_BITS-1:0] o_inflight
);

  localparam int LAG_BITS = $clog2(STAMP_LAG + 1);
  localparam int SEQ_DELAY = 2;

  // ===========================================================================
  // Declarations
  // ===========================================================================
  logic               [ EPOCH_BITS-1:0]                    epoch_r;
  logic               [ EPOCH_BITS-1:0]                    epoch_nxt;
  logic                                                    active;
  logic                                                    active_nxt;
  logic                                                    shadow;
  logic                                                    shadow_nxt;

  logic               [ BANK_COUNT-1:0]                    committed_r;
  logic               [ BANK_COUNT-1:0]                    committed_nxt;
  logic               [ BANK_COUNT-1:0]                    checked_r;
  logic               [ BANK_COUNT-1:0]                    checked_nxt;
  logic               [ BANK_COUNT-1:0]                    passed_r;
  logic               [ BANK_COUNT-1:0]                    passed_nxt;
  logic               [ BANK_COUNT-1:0][     CRC_BITS-1:0] check_crc_r;

  logic               [            1:0]                    action_r;
  logic               [            1:0]                    action_nxt;
  logic               [   CRC_BITS-1:0]                    commit_crc_r;
  nwl_commit_status_t                                      status_r;
  nwl_commit_status_t                                      status_nxt;
  logic               [  SEQ_DELAY-1:0]                    seq_pipe_r;
  logic               [   SEQ_BITS-1:0]                    commit_seq_r;

  logic                                                    strobe;
  logic                                                    arm_commit;
  logic                                                    arm_revert;
  logic               [REASON_BITS-1:0]                    reason;
  logic                                                    ready;

  logic               [ BANK_COUNT-1:0][INFLIGHT_BITS-1:0] inflight_r;
  logic               [ BANK_COUNT-1:0][INFLIGHT_BITS-1:0] inflight_nxt;
  logic               [ BANK_COUNT-1:0][              1:0] exit_count;
  logic               [ BANK_COUNT-1:0][     LAG_BITS-1:0] lag_r;
  logic               [ BANK_COUNT-1:0][     LAG_BITS-1:0] lag_nxt;
  logic               [ BANK_COUNT-1:0]                    in_use_r;
  logic               [ BANK_COUNT-1:0]                    in_use_nxt;
  logic                                                    commit_done_r;
  logic                                                    commit_done_nxt;
  logic                                                    drain_r;
  logic                                                    drain_nxt;

  assign active = epoch_r[0];
  assign shadow = !epoch_r[0];

  // ===========================================================================
  // Strobe evaluation
  // ===========================================================================
  // The verdict comes from flops alone, so the strobe inputs only gate it at
  // the end and i_commit keeps to its input budget.
  assign arm_commit = (action_r == CACT_COMMIT);
  assign arm_revert = (action_r == CACT_REVERT);

  always_comb begin
    reason = REASON_NONE;
    if (!arm_commit && !arm_revert) begin
      reason = REASON_NOT_ARMED;
    end else if (i_access_busy) begin
      reason = REASON_ACCESS_BUSY;
    end else if (arm_commit) begin
      if (in_use_r[shadow]) begin
        reason = REASON_BANK_IN_USE;
      end else if (!checked_r[shadow]) begin
        reason = REASON_NOT_CHECKED;
      end else if (!passed_r[shadow]) begin
        reason = REASON_CHECK_FAILED;
      end else if (check_crc_r[shadow] != commit_crc_r) begin
        reason = REASON_CRC_MISMATCH;
      end
    end else if (!committed_r[shadow]) begin
      reason = REASON_NO_REVERT;
    end
  end

  assign ready    = (reason == REASON_NONE);
  assign strobe   = i_commit || i_local_strobe;
  assign o_accept = strobe && ready;
  assign o_refuse = strobe && !ready;

  // Accepted actions, for the counters
  assign o_accept_commit = o_accept && arm_commit;
  assign o_accept_revert = o_accept && arm_revert;

  always_comb begin
    status_nxt = status_r;
    if (strobe) begin
      status_nxt.seen     = 1'b1;
      status_nxt.accepted = ready;
      status_nxt.action   = (arm_commit || arm_revert) ? action_r : CACT_NONE;
      status_nxt.reason   = reason;
    end
  end

  // ===========================================================================
  // Arming and expected CRC
  // ===========================================================================
  // A strobe clears the armed action, and an arming write of the same cycle
  // arms after it
  always_comb begin
    action_nxt = action_r;
    if (strobe) begin
      action_nxt = CACT_NONE;
    end
    if (i_arm_write) begin
      action_nxt = i_arm_action;
    end
  end

  // ===========================================================================
  // Epoch and bank state
  // ===========================================================================
  assign epoch_nxt  = o_accept ? epoch_r + EPOCH_BITS'(1) : epoch_r;
  assign active_nxt = epoch_nxt[0];
  assign shadow_nxt = !epoch_nxt[0];

  // A table write is never accepted in the cycle of an accepted strobe, and a
  // check never finishes while a write is possible, so the updates are apart
  always_comb begin
    committed_nxt = committed_r;
    checked_nxt   = checked_r;
    passed_nxt    = passed_r;
    if (o_accept && arm_commit) begin
      committed_nxt[shadow] = 1'b1;
    end
    if (i_check_finish) begin
      checked_nxt[i_check_result.bank] = 1'b1;
      passed_nxt[i_check_result.bank]  = i_check_result.pass;
    end
    if (i_bank_write) begin
      committed_nxt[i_bank_write_sel] = 1'b0;
      checked_nxt[i_bank_write_sel]   = 1'b0;
    end
  end

  // ===========================================================================
  // In-flight counts
  // ===========================================================================
  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      exit_count[bank] = '0;
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        exit_count[bank] = exit_count[bank]
                         + 2'(i_exit_valid[engine] && (i_exit_bank[engine] == 1'(bank)));
      end
      inflight_nxt[bank] = inflight_r[bank]
                         + INFLIGHT_BITS'(i_inflight_inc[bank])
                         - INFLIGHT_BITS'(i_inflight_dec[bank])
                         - INFLIGHT_BITS'(exit_count[bank]);
    end
  end

  // ===========================================================================
  // Use and drain
  // ===========================================================================
  // The stamp lag restarts every cycle the bank is active, so it runs out
  // STAMP_LAG cycles after the last beat stamped with the bank
  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      if (active == 1'(bank)) begin
        lag_nxt[bank] = LAG_BITS'(STAMP_LAG);
      end else if (lag_r[bank] != '0) begin
        lag_nxt[bank] = lag_r[bank] - LAG_BITS'(1);
      end else begin
        lag_nxt[bank] = '0;
      end
      in_use_nxt[bank] = (active_nxt == 1'(bank)) || (lag_nxt[bank] != '0)
                       || (inflight_nxt[bank] != '0);
    end
  end

  assign commit_done_nxt = !in_use_nxt[shadow_nxt];
  assign drain_nxt       = o_accept || (drain_r && !commit_done_nxt);
  assign o_drain_done    = drain_r && commit_done_nxt && !o_accept;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r       <= '0;
      committed_r   <= '0;
      checked_r     <= '0;
      passed_r      <= '0;
      action_r      <= CACT_NONE;
      commit_crc_r  <= '0;
      status_r      <= '0;
      seq_pipe_r    <= '0;
      commit_seq_r  <= '0;
      inflight_r    <= '0;
      lag_r         <= '0;
      in_use_r      <= BANK_COUNT'(1);
      commit_done_r <= 1'b0;
      drain_r       <= 1'b0;
    end else begin
      epoch_r       <= epoch_nxt;
      committed_r   <= committed_nxt;
      checked_r     <= checked_nxt;
      passed_r      <= passed_nxt;
      action_r      <= action_nxt;
      status_r      <= status_nxt;
      seq_pipe_r    <= {seq_pipe_r[SEQ_DELAY-2:0], o_accept};
      inflight_r    <= inflight_nxt;
      lag_r         <= lag_nxt;
      in_use_r      <= in_use_nxt;
      commit_done_r <= commit_done_nxt;
      drain_r       <= drain_nxt;
      if (i_crc_write) begin
        commit_crc_r <= (commit_crc_r & ~i_crc_mask) | (i_crc_wdata & i_crc_mask);
      end
      // The sequence counter passes the starts of a beat two cycles after it
      if (seq_pipe_r[SEQ_DELAY-1]) begin
        commit_seq_r <= i_next_seq;
      end
    end
  end

  // Only read together with checked_r
  always_ff @(posedge i_clk) begin
    if (i_check_finish) begin
      check_crc_r[i_check_result.bank] <= i_check_result.crc;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_epoch                 = epoch_r;
  assign o_bank_status.active    = active;
  assign o_bank_status.in_use    = in_use_r;
  assign o_bank_status.committed = committed_r;
  assign o_bank_status.checked   = checked_r & passed_r;
  assign o_active_committed      = committed_r[active];
  assign o_commit_done           = commit_done_r;
  assign o_action                = action_r;
  assign o_commit_crc            = commit_crc_r;
  assign o_status                = status_r;
  assign o_commit_seq            = commit_seq_r;
  assign o_inflight              = inflight_r;

  // Only the result's bank, pass flag and CRC are kept per bank
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_result;
  assign unused_result = ^{i_check_result.index, i_check_result.step, i_check_result.rule};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int DRAIN_LIMIT = 256;
  localparam int QUIET_COUNT_BITS = $clog2(DRAIN_LIMIT + 1);

  logic                                           started_r;
  logic [QUIET_COUNT_BITS-1:0]                    quiet_cycles_r;
  logic [      BANK_COUNT-1:0][INFLIGHT_BITS+1:0] inflight_gain;
  logic [      BANK_COUNT-1:0][INFLIGHT_BITS+1:0] inflight_loss;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r      <= 1'b0;
      quiet_cycles_r <= '0;
    end else begin
      started_r <= 1'b1;
      if (i_inflight_inc != '0) begin
        quiet_cycles_r <= '0;
      end else if (quiet_cycles_r < QUIET_COUNT_BITS'(DRAIN_LIMIT)) begin
        quiet_cycles_r <= quiet_cycles_r + 1'b1;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      inflight_gain[bank] = (INFLIGHT_BITS + 2)'(inflight_r[bank])
                          + (INFLIGHT_BITS + 2)'(i_inflight_inc[bank]);
      inflight_loss[bank] = (INFLIGHT_BITS + 2)'(i_inflight_dec[bank])
                          + (INFLIGHT_BITS + 2)'(exit_count[bank]);
    end
  end

  // Strobe and arming
  a_arm_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (strobe && !i_arm_write) |=> (action_r == CACT_NONE));

  a_epoch_on_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |=> (epoch_r == $past(
      epoch_r
  ) + EPOCH_BITS'(1)));

  a_epoch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_accept |=> $stable(epoch_r));

  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_accept |-> (!i_access_busy && (arm_commit || arm_revert)));

  a_commit_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_accept && arm_commit) |-> (!in_use_r[shadow] && checked_r[shadow] && passed_r[shadow]));

  a_revert_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_accept && arm_revert) |-> committed_r[shadow]);

  // Bank use and drain
  a_active_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use_r[active]);

  a_done_shadow_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    started_r |-> (o_commit_done == !in_use_r[shadow]));

  a_done_low_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |=> !o_commit_done);

  a_active_committed_only_by_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_accept |=> $stable(
      o_active_committed
  ));

  a_no_write_on_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_accept && i_bank_write));

  a_write_shadow_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bank_write |-> !in_use_r[i_bank_write_sel]);

  // In-flight counts
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_inflight_check
    a_inflight_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inflight_gain[bank] >= inflight_loss[bank]);

    a_inflight_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (inflight_gain[bank] - inflight_loss[bank]) < (INFLIGHT_BITS + 2)'(1 << INFLIGHT_BITS));
  end

  a_inflight_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (quiet_cycles_r == QUIET_COUNT_BITS'(DRAIN_LIMIT)) |-> (inflight_r == '0));

  // Corners
  c_revert_in_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_accept && arm_revert && drain_r);

  c_commit_refused_in_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_refuse && arm_commit && drain_r);

  c_two_strobe_sources :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && i_local_strobe);

  c_strobe_and_arm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) strobe && i_arm_write);

  c_drain_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_done);

  for (genvar code = 1; code <= int'(REASON_NO_REVERT); code++) begin : g_reason_cover
    c_reason :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_refuse && (reason == REASON_BITS'(code)));
  end
`endif

endmodule
