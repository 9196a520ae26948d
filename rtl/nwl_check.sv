// =============================================================================
// nwl_check.sv : Shadow bank CRC and consistency check
// =============================================================================

module nwl_check
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                                i_start,
    input logic                                                i_bank,
    input nwl_port_entry_t [BANK_COUNT-1:0][   PORT_COUNT-1:0] i_port_table,
    input logic            [BANK_COUNT-1:0]                    i_bank_in_use,

    output nwl_tbl_req_t                     o_tbl_req,
    input  logic         [TBL_DATA_BITS-1:0] i_tbl_rdata,

    output logic           o_busy,
    output logic           o_finish,
    output nwl_check_res_t o_finish_result,
    output logic           o_done,
    output nwl_check_res_t o_result
);

  // Placeholder until the check sequencer is built: never busy, never done
  assign o_tbl_req       = '0;
  assign o_busy          = 1'b0;
  assign o_finish        = 1'b0;
  assign o_finish_result = '0;
  assign o_done          = 1'b0;
  assign o_result        = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_clk, i_rst_n, i_start, i_bank, i_port_table, i_bank_in_use,
                           i_tbl_rdata};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
