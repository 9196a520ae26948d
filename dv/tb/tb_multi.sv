// =============================================================================
// tb_multi.sv : Several parser instances on one commit strobe
// =============================================================================

module tb_multi #(
    parameter int INSTANCES = 2
);
  import nwl_pkg::*;
  import nwl_tb_pkg::*;
  import nwl_tb_multi_pkg::*;

  logic                 clk;
  logic [INSTANCES-1:0] done;
  virtual nwl_tb_if     unit_if[INSTANCES];

  nwl_tb_chip_if chip_if (.clk(clk));

  assign chip_if.done_all = &done;

  // ===========================================================================
  // Instances
  // ===========================================================================
  for (genvar i = 0; i < INSTANCES; i++) begin : g_unit
    logic view_clk;

    nwl_tb_if tb_if (.clk(view_clk));

    nwl_top u_dut (
        .i_clk        (clk),
        .i_rst_n      (tb_if.rst_n),
        .i_seg_valid  (tb_if.seg_valid),
        .i_seg_start  (tb_if.seg_start),
        .i_seg_end    (tb_if.seg_end),
        .i_seg_empty  (tb_if.seg_empty),
        .i_seg_error  (tb_if.seg_error),
        .i_seg_port   (tb_if.seg_port),
        .i_seg_data   (tb_if.seg_data),
        .o_res_valid  (tb_if.res_valid),
        .i_res_ready  (tb_if.res_ready),
        .o_res        (tb_if.res),
        .i_psel       (tb_if.psel),
        .i_penable    (tb_if.penable),
        .i_pwrite     (tb_if.pwrite),
        .i_paddr      (tb_if.paddr),
        .i_pwdata     (tb_if.pwdata),
        .i_pstrb      (tb_if.pstrb),
        .i_pprot      (tb_if.pprot),
        .o_pready     (tb_if.pready),
        .o_prdata     (tb_if.prdata),
        .o_pslverr    (tb_if.pslverr),
        .o_irq        (tb_if.irq),
        .i_commit     (chip_if.commit),
        .o_commit_done(tb_if.commit_done)
    );

    assign done[i] = tb_if.commit_done;

    // The testbench of instance i runs on a copy of the clock delayed by
    // (i + 1) x VIEW_SKEW_PS. No two instances then act in the same time
    // step, and each selects its model context before it acts.
    nwl_tb_clock #(
        .DELAY_PS(VIEW_SKEW_PS * (i + 1))
    ) u_view_clock (
        .o_clk(view_clk)
    );

    // Quiet inputs until the first cycle is driven
    initial begin
      tb_if.quiet();
      unit_if[i] = tb_if;
    end
  end

  nwl_tb_clock u_clock (.o_clk(clk));

  initial begin
    nwl_multi_test test;
    chip_if.commit = 1'b0;
    #1;
    test = new(chip_if);
    for (int i = 0; i < INSTANCES; i++) test.add_unit(unit_if[i]);
    test.run();
  end

endmodule
