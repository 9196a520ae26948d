// =============================================================================
// nwl_disp.sv : Engine alternation and context start
// =============================================================================

module nwl_disp
  import nwl_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic            [             1:0]                 i_win_valid,
    input  nwl_win_t        [             1:0]                 i_win,
    input  nwl_port_entry_t [  BANK_COUNT-1:0][PORT_COUNT-1:0] i_port_table,
    output logic            [ENGINE_COUNT-1:0]                 o_ctx_valid,
    output nwl_ctx_t        [ENGINE_COUNT-1:0]                 o_ctx
);

  localparam int LANE_COUNT = 2;

  // ===========================================================================
  // Declarations
  // ===========================================================================
  logic                               next_engine_r;
  logic                               next_engine_nxt;

  nwl_port_entry_t [  LANE_COUNT-1:0] lane_entry;
  nwl_ctx_t        [  LANE_COUNT-1:0] lane_ctx;

  logic            [ENGINE_COUNT-1:0] ctx_valid_nxt;
  nwl_ctx_t        [ENGINE_COUNT-1:0] ctx_nxt;
  logic            [ENGINE_COUNT-1:0] ctx_valid_r;
  nwl_ctx_t        [ENGINE_COUNT-1:0] ctx_r;

  // ===========================================================================
  // Context start
  // ===========================================================================
  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      lane_entry[lane]        = i_port_table[i_win[lane].epoch[0]][i_win[lane].port];

      // Stamps
      lane_ctx[lane]          = '0;
      lane_ctx[lane].window   = i_win[lane].data;
      lane_ctx[lane].win_len  = i_win[lane].len;
      lane_ctx[lane].long_pkt = i_win[lane].long_pkt;
      lane_ctx[lane].seq      = i_win[lane].seq;
      lane_ctx[lane].port     = i_win[lane].port;
      lane_ctx[lane].epoch    = i_win[lane].epoch;
      lane_ctx[lane].gap      = i_win[lane].gap;

      // Start state
      if (i_win[lane].rx_error) begin
        lane_ctx[lane].state    = ST_EXCEPT;
        lane_ctx[lane].exc.kind = EXC_RX_ERROR;
        lane_ctx[lane].exc.step = STEP_NONE;
      end else if (!i_win[lane].prog_ok || !lane_entry[lane].valid) begin
        lane_ctx[lane].state    = ST_EXCEPT;
        lane_ctx[lane].exc.kind = EXC_NO_PROGRAM;
        lane_ctx[lane].exc.step = STEP_NONE;
      end else begin
        lane_ctx[lane].state  = ST_ACTIVE;
        lane_ctx[lane].index  = lane_entry[lane].start_index;
        lane_ctx[lane].offset = OFFSET_BITS'(lane_entry[lane].start_offset);
      end
    end
  end

  // ===========================================================================
  // Alternation
  // ===========================================================================
  // Lane 0 goes to the next engine in turn, lane 1 to the other one
  always_comb begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      if (engine[0] == next_engine_r) begin
        ctx_valid_nxt[engine] = i_win_valid[0];
        ctx_nxt[engine]       = lane_ctx[0];
      end else begin
        ctx_valid_nxt[engine] = i_win_valid[1];
        ctx_nxt[engine]       = lane_ctx[1];
      end
    end

    // Toggle on an odd count sent
    next_engine_nxt = next_engine_r ^ (i_win_valid[0] ^ i_win_valid[1]);
  end

  // ===========================================================================
  // Dispatch register
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_engine_r <= '0;
      ctx_valid_r   <= '0;
    end else begin
      next_engine_r <= next_engine_nxt;
      ctx_valid_r   <= ctx_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      if (ctx_valid_nxt[engine]) begin
        ctx_r[engine] <= ctx_nxt[engine];
      end
    end
  end

  assign o_ctx_valid = ctx_valid_r;
  assign o_ctx       = ctx_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (ENGINE_COUNT != LANE_COUNT) begin : g_geometry_check
    $error("nwl_disp expects two engines");
  end

  logic out_turn_r;

  // Engine expected for the next packet, counted at the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_turn_r <= '0;
    end else begin
      out_turn_r <= out_turn_r ^ ($countones(o_ctx_valid) == 1);
    end
  end

  a_win_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_valid[1] |-> i_win_valid[0]);

  // Every window sent leaves on its own engine
  a_sent_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ($countones(
      o_ctx_valid
  ) == $countones(
      $past(i_win_valid)
  )));

  a_lane0_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_valid[0] |=> (o_ctx_valid[$past(
      next_engine_r
  )] && (o_ctx[$past(
      next_engine_r
  )].seq == $past(
      i_win[0].seq
  ))));

  a_alternation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($countones(
      o_ctx_valid
  ) == 1) |-> o_ctx_valid[out_turn_r]);
`endif

endmodule
