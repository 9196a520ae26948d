// =============================================================================
// nwl_gate_stage.sv : Stage shell over per-step Yosys netlists
// =============================================================================

// Icarus cannot elaborate the stage RTL, so each STEP value is written out by
// Yosys as its own module, and this shell stands in for nwl_stage by name.
module nwl_stage
  import nwl_pkg::*;
#(
    parameter int STEP = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     [ENGINE_COUNT-1:0] i_ctx_valid,
    input  nwl_ctx_t [ENGINE_COUNT-1:0] i_ctx,
    output logic     [ENGINE_COUNT-1:0] o_ctx_valid,
    output nwl_ctx_t [ENGINE_COUNT-1:0] o_ctx,

    input  nwl_tbl_req_t                     i_tbl_req,
    output logic         [TBL_DATA_BITS-1:0] o_tbl_rdata
);

  // ===========================================================================
  // Netlist of this step
  // ===========================================================================
  if (STEP == 0) begin : g_step0
    nwl_stage_step0 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 1) begin : g_step1
    nwl_stage_step1 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 2) begin : g_step2
    nwl_stage_step2 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 3) begin : g_step3
    nwl_stage_step3 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 4) begin : g_step4
    nwl_stage_step4 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 5) begin : g_step5
    nwl_stage_step5 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 6) begin : g_step6
    nwl_stage_step6 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 7) begin : g_step7
    nwl_stage_step7 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 8) begin : g_step8
    nwl_stage_step8 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 9) begin : g_step9
    nwl_stage_step9 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 10) begin : g_step10
    nwl_stage_step10 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else if (STEP == 11) begin : g_step11
    nwl_stage_step11 u_netlist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_ctx_valid(i_ctx_valid),
        .i_ctx      (i_ctx),
        .o_ctx_valid(o_ctx_valid),
        .o_ctx      (o_ctx),
        .i_tbl_req  (i_tbl_req),
        .o_tbl_rdata(o_tbl_rdata)
    );
  end else begin : g_no_netlist
    initial $fatal(1, "no stage netlist for STEP %0d", STEP);
  end

endmodule
