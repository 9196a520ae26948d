// =============================================================================
// fv_nwl_disp.sv : Formal harness for engine alternation
// =============================================================================

module fv_nwl_disp
  import nwl_pkg::*;
(
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic            [           1:0]                 i_win_valid,
    input nwl_win_t        [           1:0]                 i_win,
    input nwl_port_entry_t [BANK_COUNT-1:0][PORT_COUNT-1:0] i_port_table
);

  localparam int LANES = 2;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic     [ENGINE_COUNT-1:0] ctx_valid;
  nwl_ctx_t [ENGINE_COUNT-1:0] ctx;

  nwl_disp u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_win_valid (i_win_valid),
      .i_win       (i_win),
      .i_port_table(i_port_table),
      .o_ctx_valid (ctx_valid),
      .o_ctx       (ctx)
  );

  // ===========================================================================
  // Expected engine of every packet
  // ===========================================================================
  // Packets are numbered in arrival order, lane 0 first. Packet n goes to
  // engine n mod 2 one cycle later, carrying its window and stamps.
  logic                        parity_r;
  logic     [ENGINE_COUNT-1:0] exp_valid;
  nwl_win_t [ENGINE_COUNT-1:0] exp_win;
  logic     [ENGINE_COUNT-1:0] exp_valid_r;
  nwl_win_t [ENGINE_COUNT-1:0] exp_win_r;
  logic     [ENGINE_COUNT-1:0] stamp_match;

  always_comb begin
    exp_valid = '0;
    exp_win   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_win_valid[lane]) begin
        exp_valid[parity_r^lane[0]] = 1'b1;
        exp_win[parity_r^lane[0]]   = i_win[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r    <= 1'b0;
      exp_valid_r <= '0;
    end else begin
      parity_r    <= parity_r ^ i_win_valid[0] ^ i_win_valid[1];
      exp_valid_r <= exp_valid;
    end
    exp_win_r <= exp_win;
  end

  // Stamps and window carried into the context
  always_comb begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      stamp_match[engine] = (ctx[engine].window == exp_win_r[engine].data)
                          && (ctx[engine].win_len == exp_win_r[engine].len)
                          && (ctx[engine].long_pkt == exp_win_r[engine].long_pkt)
                          && (ctx[engine].seq == exp_win_r[engine].seq)
                          && (ctx[engine].port == exp_win_r[engine].port)
                          && (ctx[engine].epoch == exp_win_r[engine].epoch)
                          && (ctx[engine].gap == exp_win_r[engine].gap);
    end
  end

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
  f_win_lane_order :
  assume property (@(posedge i_clk) !i_win_valid[1] || i_win_valid[0]);

  // Alternation, one context per packet
  f_ctx_valid :
  assert property (@(posedge i_clk) !i_rst_n || (ctx_valid == exp_valid_r));

  f_ctx_engine0 :
  assert property (@(posedge i_clk) !i_rst_n || !ctx_valid[0] || stamp_match[0]);

  f_ctx_engine1 :
  assert property (@(posedge i_clk) !i_rst_n || !ctx_valid[1] || stamp_match[1]);

  // Bookkeeping
  f_turn :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.next_engine_r == parity_r));

  // Reach
  c_one_then_two :
  cover property (@(posedge i_clk) i_rst_n && parity_r && (ctx_valid == 2'b11));
`else
  // Inputs
  a_win_lane_order :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_win_valid[1] |-> i_win_valid[0]);

  // Alternation, one context per packet
  a_ctx_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_valid == exp_valid_r);

  a_ctx_engine0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_valid[0] |-> stamp_match[0]);

  a_ctx_engine1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_valid[1] |-> stamp_match[1]);

  // Bookkeeping
  a_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.next_engine_r == parity_r);

  // Reach
  c_one_then_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) parity_r && (ctx_valid == 2'b11));
`endif

endmodule
