// =============================================================================
// fv_nwl_access.sv : Formal harness for table access to banks out of use
// =============================================================================

module fv_nwl_access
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

    input logic        [  BANK_COUNT-1:0][2:0] i_inflight_inc,
    input logic        [  BANK_COUNT-1:0][2:0] i_inflight_dec,
    input logic        [ENGINE_COUNT-1:0]      i_exit_valid,
    input logic        [ENGINE_COUNT-1:0]      i_exit_bank,
    input nwl_rx_evt_t                         i_rx_evt,
    input logic        [             1:0]      i_res_drop,
    input logic        [    SEQ_BITS-1:0]      i_next_seq,

    input logic [STEP_BITS-1:0] i_step
);

  localparam int SUM_BITS = INFLIGHT_BITS + 3;
  localparam int LAG_BITS = $clog2(STAMP_LAG + 1);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  // One stage stands for all twelve, with its step number chosen freely.
  // Traffic is left out, since only the configuration side of the table
  // ports is checked here.
  logic                                                  pready;
  logic            [                 31:0]               prdata;
  logic                                                  pslverr;
  logic                                                  irq;
  logic                                                  commit_done;
  logic            [       EPOCH_BITS-1:0]               epoch;
  logic                                                  prog_ok;
  nwl_port_entry_t [       BANK_COUNT-1:0][PORT_COUNT-1:0] port_table;
  nwl_tbl_req_t                                          tbl_req;
  logic            [    TBL_DATA_BITS-1:0]               tbl_rdata;
  nwl_ecc_evt_t                                          tbl_ecc;
  nwl_ecc_evt_t    [     ENGINE_COUNT-1:0]               stage_ecc_evt;
  logic            [     ENGINE_COUNT-1:0]               stage_valid;
  nwl_ctx_t        [     ENGINE_COUNT-1:0]               stage_ctx;

  nwl_cfg u_cfg (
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
      .i_tbl_rdata   (tbl_rdata),
      .i_tbl_ecc     (tbl_ecc),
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
      .i_ecc_evt     ('0)
  );

  nwl_stage u_stage (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_step     (i_step),
      .i_ctx_valid('0),
      .i_ctx      ('0),
      .o_ctx_valid(stage_valid),
      .o_ctx      (stage_ctx),
      .i_tbl_req  (tbl_req),
      .o_tbl_rdata(tbl_rdata),
      .o_tbl_ecc  (tbl_ecc),
      .o_ecc_evt  (stage_ecc_evt)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{pready, prdata, pslverr, irq, commit_done, prog_ok, port_table, stage_valid,
                            stage_ctx, stage_ecc_evt};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Bank state
  // ===========================================================================
  // Only the active bank bit of the epoch is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EPOCH_BITS-1:0] epoch_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                active;
  logic [BANK_COUNT-1:0]               in_use;
  logic [BANK_COUNT-1:0][LAG_BITS-1:0] lag;
  logic [BANK_COUNT-1:0]               free;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] gain;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] loss;

  assign epoch_seen = epoch;
  assign active     = epoch[0];
  assign in_use = u_cfg.u_commit.in_use_r;
  assign lag    = u_cfg.u_commit.lag_r;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      free[bank] = !in_use[bank] && (active != 1'(bank));
      gain[bank] = SUM_BITS'(u_cfg.u_commit.inflight_r[bank]) + SUM_BITS'(i_inflight_inc[bank]);
      loss[bank] = SUM_BITS'(i_inflight_dec[bank]) + SUM_BITS'(u_cfg.u_commit.exit_count[bank]);
    end
  end

  // ===========================================================================
  // Table accesses
  // ===========================================================================
  // A microcode or transition entry is reached from the request register of
  // the stage. Port start entries are registers of nwl_cfg, written by a
  // command and read by a command or by the check.
  /* verilator lint_off UNUSEDSIGNAL */
  nwl_tbl_req_t stage_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         uc_reach;
  logic         tc_reach;
  logic         port_reach;
  logic         port_reach_bank;
  logic         check_port_reach;
  logic [TBL_RD_LATENCY+1:0] cmd_phase;

  assign stage_req        = u_stage.tbl_req;
  assign uc_reach         = u_stage.u_ucode.cfg_use != '0;
  assign tc_reach         = u_stage.tc_cfg_en;
  assign port_reach       = u_cfg.port_write || u_cfg.port_read;
  assign port_reach_bank  = u_cfg.cmd_r.bank;
  assign cmd_phase        = {u_cfg.read_done_r, u_cfg.read_pipe_r, u_cfg.issue_r};
  assign check_port_reach = u_cfg.u_check.issue_r.valid
                          && (u_cfg.u_check.issue_r.table_id == TBL_PORT);

  // ===========================================================================
  // Check sequencer position
  // ===========================================================================
  // Entry n of the image is issued when the cycle count of the check is n + 1
  localparam int CHECK_COUNT_BITS = $clog2(CHECK_CYCLES);
  localparam int STEP_ENTRIES = UC_DEPTH + TC_ENTRIES;

  logic [CHECK_COUNT_BITS-1:0] check_count;
  logic [CHECK_COUNT_BITS-1:0] issue_number;
  logic                        issue_legal;
  logic                        check_place_ok;

  assign check_count = u_cfg.u_check.count_r;

  always_comb begin
    logic [1:0]               table_id;
    logic [STEP_BITS-1:0]     step;
    logic [TC_INDEX_BITS-1:0] index;
    table_id = u_cfg.u_check.issue_r.table_id;
    step     = u_cfg.u_check.issue_r.step;
    index    = u_cfg.u_check.issue_r.index;
    case (table_id)
      TBL_PORT: begin
        issue_legal  = (step == '0) && (int'(index) < PORT_COUNT);
        issue_number = CHECK_COUNT_BITS'(index);
      end
      TBL_UCODE: begin
        issue_legal  = (int'(step) < STEP_COUNT) && (int'(index) < UC_DEPTH);
        issue_number = CHECK_COUNT_BITS'(PORT_COUNT + int'(step) * STEP_ENTRIES + int'(index));
      end
      TBL_TCAM: begin
        issue_legal  = int'(step) < STEP_COUNT;
        issue_number = CHECK_COUNT_BITS'(PORT_COUNT + int'(step) * STEP_ENTRIES + UC_DEPTH
                                         + int'(index));
      end
      default: begin
        issue_legal  = 1'b0;
        issue_number = '0;
      end
    endcase
    if (!u_cfg.u_check.busy_r) begin
      check_place_ok = !u_cfg.u_check.issue_r.valid;
    end else if (u_cfg.u_check.issue_r.valid) begin
      check_place_ok = issue_legal && (check_count == issue_number + 1'b1);
    end else begin
      check_place_ok = (int'(check_count) > CHECK_ENTRIES) && (int'(check_count) < CHECK_CYCLES);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FORMAL
  logic                 init_r;
  logic [STEP_BITS-1:0] step_r;
  logic                 setup_r;
  logic                 reset_r;
  logic                 wait_r;
  logic [         11:0] paddr_r;
  logic                 pwrite_r;
  logic [         31:0] pwdata_r;
  logic [          3:0] pstrb_r;

  fv_nwl_reset_first u_reset_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_init (init_r)
  );

  always_ff @(posedge i_clk) begin
    step_r   <= i_step;
    setup_r  <= i_psel && !i_penable;
    reset_r  <= !i_rst_n;
    wait_r   <= i_psel && i_penable && !pready;
    paddr_r  <= i_paddr;
    pwrite_r <= i_pwrite;
    pwdata_r <= i_pwdata;
    pstrb_r  <= i_pstrb;
  end

  // Inputs
  f_step :
  assume property (@(posedge i_clk) (int'(i_step) < STEP_COUNT) && (init_r || (i_step == step_r)));

  // APB requester
  f_apb_enable :
  assume property (@(posedge i_clk) !i_penable || i_psel);

  f_apb_access :
  assume property (@(posedge i_clk) init_r || !(setup_r || wait_r)
                   || (i_psel && i_penable && (i_paddr == paddr_r) && (i_pwrite == pwrite_r)
                       && (i_pwdata == pwdata_r) && (i_pstrb == pstrb_r)));

  f_apb_phase :
  assume property (@(posedge i_clk) !(i_psel && i_penable) || (!init_r && (setup_r || wait_r)));

  // Count inputs as the lag and front proofs state them. Counts in reset are
  // discarded, so they are assumed only while reset is high.
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_count_input
    f_inc_in_use :
    assume property (@(posedge i_clk) !i_rst_n || (i_inflight_inc[bank] == '0)
                     || (lag[bank] >= LAG_BITS'(STAMP_LAG - 2)));

    f_no_underflow :
    assume property (@(posedge i_clk) !i_rst_n || (gain[bank] >= loss[bank]));
  end

  // Every table access reaches a bank out of use
  f_uc_free :
  assert property (@(posedge i_clk) !i_rst_n || !uc_reach || free[stage_req.bank]);

  f_tc_free :
  assert property (@(posedge i_clk) !i_rst_n || !tc_reach || free[stage_req.bank]);

  f_port_free :
  assert property (@(posedge i_clk) !i_rst_n || !port_reach || free[port_reach_bank]);

  f_check_port_free :
  assert property (@(posedge i_clk) !i_rst_n || !check_port_reach
                   || free[u_cfg.u_check.bank_r]);

  // Requests on their way keep their bank out of use
  f_stage_req_free :
  assert property (@(posedge i_clk) !i_rst_n || !stage_req.valid || free[stage_req.bank]);

  f_cfg_req_free :
  assert property (@(posedge i_clk) !i_rst_n || !tbl_req.valid || free[tbl_req.bank]);

  f_cmd_next_free :
  assert property (@(posedge i_clk) !i_rst_n || !u_cfg.cmd_go_r
                   || (free[u_cfg.cmd_r.bank] && u_cfg.access_r));

  f_cmd_free :
  assert property (@(posedge i_clk) !i_rst_n
                   || !(u_cfg.busy_r || u_cfg.issue_r || u_cfg.tbl_valid_r)
                   || free[u_cfg.cmd_r.bank]);

  f_cmd_sequence :
  assert property (@(posedge i_clk) !i_rst_n || ((!u_cfg.tbl_valid_r
                   || ((u_cfg.cmd_r.table_id != TBL_PORT)
                       && (u_cfg.cmd_r.write ? u_cfg.issue_r : u_cfg.cmd_go_r)))
                   && (!u_cfg.issue_r || u_cfg.busy_r)
                   && (!u_cfg.read_done_r || u_cfg.busy_r)
                   && ((u_cfg.read_pipe_r == '0) || u_cfg.busy_r)
                   && ((cmd_phase & (cmd_phase - 1'b1)) == '0)));

  // A transfer set up in reset leaves access_r low and is answered at once
  // with PSLVERR, also when its access phase falls after reset
  f_apb_setup :
  assert property (@(posedge i_clk) init_r || (u_cfg.access_r == (setup_r && !reset_r)));

  f_reset_answer :
  assert property (@(posedge i_clk) init_r || !(setup_r && reset_r) || (pready && pslverr));

  // A command runs inside its own APB access phase
  f_cmd_apb :
  assert property (@(posedge i_clk) !i_rst_n || !u_cfg.busy_r
                   || (wait_r && (!u_cfg.pready_r || u_cfg.cmd_done)));

  f_cmd_go :
  assert property (@(posedge i_clk) !i_rst_n || !u_cfg.cmd_go_r
                   || (!u_cfg.busy_r && (cmd_phase == '0) && !u_cfg.pready_r && !u_cfg.check_go_r));

  f_check_free :
  assert property (@(posedge i_clk) !i_rst_n || !u_cfg.u_check.busy_r
                   || free[u_cfg.u_check.bank_r]);

  f_check_place :
  assert property (@(posedge i_clk) !i_rst_n || check_place_ok);

  f_check_go :
  assert property (@(posedge i_clk) !i_rst_n || !u_cfg.check_go_r
                   || (free[!active] && u_cfg.access_r));

  // Bank use as nwl_commit computes it
  f_in_use :
  assert property (@(posedge i_clk) !i_rst_n || ((in_use[0] == ((active == 1'b0) || (lag[0] != '0)
                   || (u_cfg.u_commit.inflight_r[0] != '0))) && (in_use[1] == ((active == 1'b1)
                   || (lag[1] != '0) || (u_cfg.u_commit.inflight_r[1] != '0)))));

  // Reach
  c_uc_write :
  cover property (@(posedge i_clk) i_rst_n && uc_reach && stage_req.write && stage_req.bank);

  c_port_write :
  cover property (@(posedge i_clk) i_rst_n && u_cfg.port_write);

  c_check_read :
  cover property (@(posedge i_clk) i_rst_n && u_cfg.u_check.busy_r && tbl_req.valid);
`else
  // Counts as the lag and front proofs state them
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_count_input
    a_inc_in_use :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_inflight_inc[bank] != '0) |-> (lag[bank] >= LAG_BITS'(STAMP_LAG - 2)));

    a_no_underflow :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) gain[bank] >= loss[bank]);
  end

  // Every table access reaches a bank out of use
  a_uc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) uc_reach |-> free[stage_req.bank]);

  a_tc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tc_reach |-> free[stage_req.bank]);

  a_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_reach |-> free[port_reach_bank]);

  a_check_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_port_reach |-> free[u_cfg.u_check.bank_r]);

  a_stage_req_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_req.valid |-> free[stage_req.bank]);

  a_check_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_place_ok);

  a_cmd_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cmd_phase & (cmd_phase - 1'b1)) == '0);

  a_reset_answer :
  assert property (@(posedge i_clk)
    (i_psel && !i_penable && !i_rst_n) |=> (pready && pslverr && !u_cfg.access_r));
`endif

endmodule
