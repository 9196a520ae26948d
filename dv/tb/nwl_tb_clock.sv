// =============================================================================
// nwl_tb_clock.sv : Testbench 320 MHz clock
// =============================================================================

module nwl_tb_clock #(
    parameter int DELAY_PS = 0
) (
    output logic o_clk
);
  import nwl_tb_pkg::*;

  initial begin
    o_clk = 1'b0;
    if (DELAY_PS != 0) #(DELAY_PS);
    forever begin
      #(CLOCK_LOW_PS) o_clk = 1'b1;
      #(CLOCK_HIGH_PS) o_clk = 1'b0;
    end
  end

endmodule
