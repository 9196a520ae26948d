// =============================================================================
// fv_nwl_cfg.sv : Formal harness for the in-flight counts and epoch
// =============================================================================

module fv_nwl_cfg
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [ 3:0] i_pstrb,
    input logic [ 2:0] i_pprot,
    input logic        i_commit,

    input logic        [TBL_DATA_BITS-1:0]      i_tbl_rdata,
    input logic        [   BANK_COUNT-1:0][2:0] i_inflight_inc,
    input logic        [   BANK_COUNT-1:0][2:0] i_inflight_dec,
    input logic        [ ENGINE_COUNT-1:0]      i_exit_valid,
    input logic        [ ENGINE_COUNT-1:0]      i_exit_bank,
    input nwl_rx_evt_t                          i_rx_evt,
    input logic        [              1:0]      i_res_drop,
    input logic        [     SEQ_BITS-1:0]      i_next_seq
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int SUM_BITS = INFLIGHT_BITS + 2;
  localparam logic [9:0] WORD_INFLIGHT = 10'h007;
  localparam int BANK1_LSB = 16;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                                             pready;
  logic            [          31:0]                 prdata;
  logic                                             pslverr;
  logic                                             irq;
  logic                                             commit_done;
  logic            [EPOCH_BITS-1:0]                 epoch;
  logic                                             prog_ok;
  nwl_port_entry_t [BANK_COUNT-1:0][PORT_COUNT-1:0] port_table;
  nwl_tbl_req_t                                     tbl_req;

  nwl_cfg u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_pready      (pready),
      .o_prdata      (prdata),
      .o_pslverr     (pslverr),
      .o_irq         (irq),
      .i_commit      (i_commit),
      .o_commit_done (commit_done),
      .o_epoch       (epoch),
      .o_prog_ok     (prog_ok),
      .o_port_table  (port_table),
      .o_tbl_req     (tbl_req),
      .i_tbl_rdata   (i_tbl_rdata),
      .i_inflight_inc(i_inflight_inc),
      .i_inflight_dec(i_inflight_dec),
      .i_exit_valid  (i_exit_valid),
      .i_exit_bank   (i_exit_bank),
      .i_rx_evt      (i_rx_evt),
      .i_res_drop    (i_res_drop),
      .i_next_seq    (i_next_seq),
      .i_res_valid   ('0),
      .i_res_ready   (1'b0),
      .i_res_kind    ('0),
      .i_ecc_evt     ('0),
      .i_tbl_ecc     ('0)
  );

  // ===========================================================================
  // Packets in flight per bank
  // ===========================================================================
  // A packet is counted in once and leaves once, by a drop or at the exit of
  // the last step. The inputs are held to that contract.
  logic [BANK_COUNT-1:0][INFLIGHT_BITS-1:0] flight_r;
  logic [BANK_COUNT-1:0][     SUM_BITS-1:0] gain;
  logic [BANK_COUNT-1:0][     SUM_BITS-1:0] loss;
  logic [BANK_COUNT-1:0]                    contract_ok;
  logic [          31:0]                    inflight_word;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      gain[bank] = SUM_BITS'(flight_r[bank]) + SUM_BITS'(i_inflight_inc[bank]);
      loss[bank] = SUM_BITS'(i_inflight_dec[bank]);
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        if (i_exit_valid[engine] && (i_exit_bank[engine] == bank[0])) begin
          loss[bank] = loss[bank] + SUM_BITS'(1);
        end
      end
      contract_ok[bank] = (loss[bank] <= gain[bank])
                        && (gain[bank] - loss[bank] < SUM_BITS'(1 << INFLIGHT_BITS));
    end
    inflight_word = '0;
    inflight_word[INFLIGHT_BITS-1:0] = flight_r[0];
    inflight_word[BANK1_LSB+:INFLIGHT_BITS] = flight_r[1];
  end

  // The read data is registered in the setup phase, so an INFLIGHT read shows
  // the count of the setup cycle in the access cycle
  logic        read_inflight_r;
  logic [31:0] inflight_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_inflight_r <= 1'b0;
    end else begin
      read_inflight_r <= i_psel && !i_penable && (i_paddr[11:2] == WORD_INFLIGHT);
    end
    inflight_word_r <= inflight_word;
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      if (!i_rst_n) begin
        flight_r[bank] <= '0;
      end else begin
        flight_r[bank] <= INFLIGHT_BITS'(gain[bank] - loss[bank]);
      end
    end
  end

  // Cycle after reset, in which o_commit_done is still low
  logic started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else begin
      started_r <= 1'b1;
    end
  end

  logic cmd_accept;
  logic cmd_bank;
  logic strobe_accept;
  logic strobe_refuse;
  logic shadow_in_use;

  assign cmd_accept    = u_dut.cmd_accept;
  assign cmd_bank      = u_dut.cmd_new.bank;
  assign strobe_accept = u_dut.strobe_accept;
  assign strobe_refuse = u_dut.strobe_refuse;
  assign shadow_in_use = u_dut.bank_status.in_use[!epoch[0]];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FORMAL
  logic init_r;

  fv_nwl_reset_first u_reset_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_init (init_r)
  );

  // Inputs
  f_contract :
  assume property (@(posedge i_clk) !i_rst_n || (contract_ok == '1));

  // Counts
  f_inflight :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.u_commit.inflight_r == flight_r));

  f_readback :
  assert property (@(posedge i_clk) !i_rst_n || !read_inflight_r || (prdata == inflight_word_r));

  f_accept_free :
  assert property (@(posedge i_clk) !i_rst_n || !cmd_accept
                   || ((flight_r[cmd_bank] == '0) && (cmd_bank != epoch[0]) && !strobe_accept));

  // Epoch and drain
  f_epoch_step :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !$past(
      i_rst_n
  ) || (epoch == ($past(
      epoch
  ) + EPOCH_BITS'($past(
      strobe_accept
  )))));

  f_done_shadow :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || (commit_done == !shadow_in_use));

  // Reach
  c_both_banks :
  cover property (@(posedge i_clk) i_rst_n && (flight_r[0] > INFLIGHT_BITS'(4))
                  && (flight_r[1] > INFLIGHT_BITS'(4)));

  c_refused_strobe :
  cover property (@(posedge i_clk) i_rst_n && strobe_refuse && cmd_accept);
`else
  // Inputs
  a_contract :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) contract_ok == '1);

  // Counts
  a_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.u_commit.inflight_r == flight_r);

  a_readback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_inflight_r |-> (prdata == inflight_word_r));

  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_accept |-> ((flight_r[cmd_bank] == '0) && (cmd_bank != epoch[0]) && !strobe_accept));

  // Epoch and drain
  a_epoch_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (epoch == ($past(
      epoch
  ) + EPOCH_BITS'($past(
      strobe_accept
  )))));

  a_done_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    started_r |-> (commit_done == !shadow_in_use));

  // Reach
  c_both_banks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (flight_r[0] > INFLIGHT_BITS'(4)) && (flight_r[1] > INFLIGHT_BITS'(4)));

  c_refused_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) strobe_refuse && cmd_accept);
`endif

  // Outputs outside the in-flight counts are not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{pready, pslverr, irq, prog_ok, port_table, tbl_req};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
