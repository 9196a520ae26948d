// =============================================================================
// tb_top.sv : Newlyn-PRS top-level testbench
// =============================================================================

module tb_top;
  import nwl_pkg::*;
  import nwl_tb_pkg::*;
  import nwl_tb_test_pkg::*;
  import nwl_tb_commit_pkg::*;
  import nwl_tb_ecc_pkg::*;
  import nwl_tb_drop_pkg::*;
  import nwl_tb_spec_pkg::*;
  import nwl_tb_label_pkg::*;

  logic clk;

  nwl_tb_if tb_if (.clk(clk));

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
      .i_commit     (tb_if.commit),
      .o_commit_done(tb_if.commit_done)
  );

  nwl_tb_clock u_clock (.o_clk(clk));

  // Quiet inputs until the first cycle is driven
  initial begin
    tb_if.quiet();
    tb_if.flip_req    = 1'b0;
    tb_if.flip_count  = 0;
    tb_if.flip_double = 1'b0;
    tb_if.flip_code   = 1'b0;
  end

  initial begin
    nwl_label_test test;
    test = new(tb_if);
    test.run();
  end

endmodule
