// =============================================================================
// nwl_tb_chip_if.sv : Chip-level commit strobe and combined done
// =============================================================================

interface nwl_tb_chip_if (
    input logic clk
);

  logic commit;
  logic done_all;

endinterface
