// =============================================================================
// nwl_top.sv : Newlyn-PRS parser top level
// =============================================================================

module nwl_top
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

    output logic        [1:0] o_res_valid,
    input  logic              i_res_ready,
    output nwl_result_t [1:0] o_res,

    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    output logic o_irq,
    input  logic i_commit,
    output logic o_commit_done
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================
  logic            [              1:0]                            win_valid;
  nwl_win_t        [              1:0]                            win;
  logic            [   BANK_COUNT-1:0][                      2:0] inflight_inc;
  logic            [   BANK_COUNT-1:0][                      2:0] inflight_dec;
  nwl_rx_evt_t                                                    rx_evt;
  logic            [     SEQ_BITS-1:0]                            next_seq;

  logic            [   EPOCH_BITS-1:0]                            epoch;
  logic                                                           prog_ok;
  nwl_port_entry_t [   BANK_COUNT-1:0][           PORT_COUNT-1:0] port_table;
  nwl_tbl_req_t                                                   tbl_req;
  logic            [TBL_DATA_BITS-1:0]                            tbl_rdata;
  logic            [   STEP_COUNT-1:0][        TBL_DATA_BITS-1:0] stage_rdata;
  nwl_ecc_evt_t    [   STEP_COUNT-1:0]                            stage_ecc;
  nwl_ecc_evt_t                                                   tbl_ecc;
  nwl_ecc_evt_t    [   STEP_COUNT-1:0][         ENGINE_COUNT-1:0] ecc_evt;

  logic            [     STEP_COUNT:0][         ENGINE_COUNT-1:0] ctx_valid;
  nwl_ctx_t        [     STEP_COUNT:0][         ENGINE_COUNT-1:0] ctx;

  logic            [ ENGINE_COUNT-1:0]                            exit_valid;
  logic            [ ENGINE_COUNT-1:0]                            exit_bank;
  logic            [              1:0]                            res_drop;
  logic            [              1:0][$bits(nwl_exc_kind_e)-1:0] res_kind;

  // ===========================================================================
  // Receive
  // ===========================================================================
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
      .i_prog_ok     (prog_ok),
      .o_win_valid   (win_valid),
      .o_win         (win),
      .o_inflight_inc(inflight_inc),
      .o_inflight_dec(inflight_dec),
      .o_evt         (rx_evt),
      .o_next_seq    (next_seq)
  );

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  nwl_disp u_disp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_win_valid (win_valid),
      .i_win       (win),
      .i_port_table(port_table),
      .o_ctx_valid (ctx_valid[0]),
      .o_ctx       (ctx[0])
  );

  // ===========================================================================
  // Header steps
  // ===========================================================================
  for (genvar step = 0; step < STEP_COUNT; step++) begin : g_stage
    nwl_stage u_stage (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_step     (STEP_BITS'(step)),
        .i_ctx_valid(ctx_valid[step]),
        .i_ctx      (ctx[step]),
        .o_ctx_valid(ctx_valid[step+1]),
        .o_ctx      (ctx[step+1]),
        .i_tbl_req  (tbl_req),
        .o_tbl_rdata(stage_rdata[step]),
        .o_tbl_ecc  (stage_ecc[step]),
        .o_ecc_evt  (ecc_evt[step])
    );
  end

  // Stages drive zero unless answering a read
  always_comb begin
    tbl_rdata = '0;
    tbl_ecc   = '0;
    for (int step = 0; step < STEP_COUNT; step++) begin
      tbl_rdata = tbl_rdata | stage_rdata[step];
      tbl_ecc   = tbl_ecc | stage_ecc[step];
    end
  end

  // ===========================================================================
  // Exit of the last step
  // ===========================================================================
  always_comb begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      exit_valid[engine] = ctx_valid[STEP_COUNT][engine];
      exit_bank[engine]  = ctx[STEP_COUNT][engine].epoch[0];
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  nwl_out u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ctx_valid(ctx_valid[STEP_COUNT]),
      .i_ctx      (ctx[STEP_COUNT]),
      .o_res_valid(o_res_valid),
      .i_res_ready(i_res_ready),
      .o_res      (o_res),
      .o_drop     (res_drop)
  );

  // Result handshake for the counters, registered in nwl_cfg
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      res_kind[lane] = o_res[lane].exc.kind;
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================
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
      .o_pready      (o_pready),
      .o_prdata      (o_prdata),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq),
      .i_commit      (i_commit),
      .o_commit_done (o_commit_done),
      .o_epoch       (epoch),
      .o_prog_ok     (prog_ok),
      .o_port_table  (port_table),
      .o_tbl_req     (tbl_req),
      .i_tbl_rdata   (tbl_rdata),
      .i_inflight_inc(inflight_inc),
      .i_inflight_dec(inflight_dec),
      .i_exit_valid  (exit_valid),
      .i_exit_bank   (exit_bank),
      .i_rx_evt      (rx_evt),
      .i_res_drop    (res_drop),
      .i_next_seq    (next_seq),
      .i_res_valid   (o_res_valid),
      .i_res_ready   (i_res_ready),
      .i_res_kind    (res_kind),
      .i_ecc_evt     (ecc_evt),
      .i_tbl_ecc     (tbl_ecc)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Results never overtake: lane 1 only with lane 0
  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid[1] |-> o_res_valid[0]);

  // Held lanes stay stable under backpressure
  a_res_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_res_valid != 2'b00 && !i_res_ready) |=> ($stable(
      o_res_valid
  ) && $stable(
      o_res
  )));
`endif

endmodule
