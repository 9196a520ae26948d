// =============================================================================
// fv_nwl_lag.sv : Formal harness for the stamp lag of counted starts
// =============================================================================

module fv_nwl_lag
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
    input logic                                 i_prog_ok,

    input logic [ENGINE_COUNT-1:0] i_exit_valid,
    input logic [ENGINE_COUNT-1:0] i_exit_bank,

    input logic                 i_commit,
    input logic                 i_local_strobe,
    input logic                 i_arm_write,
    input logic [          1:0] i_arm_action,
    input logic                 i_crc_write,
    input logic [ CRC_BITS-1:0] i_crc_wdata,
    input logic [ CRC_BITS-1:0] i_crc_mask,
    input logic                 i_access_busy,
    input logic                 i_bank_write,
    input logic                 i_bank_write_sel,
    input logic                 i_check_finish,
    input nwl_check_res_t       i_check_result
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int LAG_BITS = $clog2(STAMP_LAG + 1);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  // The stamp lag checks are made in u_dut, here in reset cycles too. They
  // read registers only, so only the power-up cycle is left out.
  logic init_r;

  /* verilator lint_off UNUSEDSIGNAL */
  logic     [           1:0]               win_valid;
  nwl_win_t [           1:0]               win;
  logic     [BANK_COUNT-1:0][         2:0] inflight_inc;
  logic     [BANK_COUNT-1:0][         2:0] inflight_dec;
  logic                                    active;
  logic     [BANK_COUNT-1:0][LAG_BITS-1:0] lag;
  logic     [BANK_COUNT-1:0]               in_use;
  logic     [BANK_COUNT-1:0]               beat_bank_use;
  /* verilator lint_on UNUSEDSIGNAL */

  fv_nwl_reset_first u_reset_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_init (init_r)
  );

  fv_nwl_rx_commit u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_skip          (init_r),
      .i_seg_valid     (i_seg_valid),
      .i_seg_start     (i_seg_start),
      .i_seg_end       (i_seg_end),
      .i_seg_empty     (i_seg_empty),
      .i_seg_error     (i_seg_error),
      .i_seg_port      (i_seg_port),
      .i_seg_data      (i_seg_data),
      .i_prog_ok       (i_prog_ok),
      .i_exit_valid    (i_exit_valid),
      .i_exit_bank     (i_exit_bank),
      .i_commit        (i_commit),
      .i_local_strobe  (i_local_strobe),
      .i_arm_write     (i_arm_write),
      .i_arm_action    (i_arm_action),
      .i_crc_write     (i_crc_write),
      .i_crc_wdata     (i_crc_wdata),
      .i_crc_mask      (i_crc_mask),
      .i_access_busy   (i_access_busy),
      .i_bank_write    (i_bank_write),
      .i_bank_write_sel(i_bank_write_sel),
      .i_check_finish  (i_check_finish),
      .i_check_result  (i_check_result),
      .o_win_valid     (win_valid),
      .o_win           (win),
      .o_inflight_inc  (inflight_inc),
      .o_inflight_dec  (inflight_dec),
      .o_active        (active),
      .o_lag           (lag),
      .o_in_use        (in_use),
      .o_beat_bank_use (beat_bank_use)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FORMAL
  c_lag_output :
  cover property (@(posedge i_clk) i_rst_n && (u_dut.u_rx.inflight_inc_r[0] != '0)
                  && (active != 1'b0));

  c_reset_output :
  cover property (@(posedge i_clk) !init_r && !i_rst_n && (u_dut.u_rx.inflight_inc_r[0] != '0)
                  && (active != 1'b0));
`endif

endmodule
