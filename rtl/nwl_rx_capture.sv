// =============================================================================
// nwl_rx_capture.sv : Window data capture and assembly
// =============================================================================

module nwl_rx_capture
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [SEG_COUNT-1:0]               i_seg_valid,
    input logic [SEG_COUNT-1:0][SEG_BITS-1:0] i_seg_data,

    input logic [MAX_STARTS-1:0]                                  i_lane_valid,
    input logic [MAX_STARTS-1:0][WIN_LEN_BITS-1:0]                i_lane_len,
    input logic [MAX_STARTS-1:0][    WIN_SEGS-1:0][SEG_COUNT-1:0] i_lane_src,
    input logic [  WIN_SEGS-2:0]                                  i_pend_use,
    input logic [  WIN_SEGS-2:0][   SEG_COUNT-1:0]                i_pend_load,

    output logic [MAX_STARTS-1:0][WIN_BITS-1:0] o_data
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int PEND_SLOTS = WIN_SEGS - 1;

  // ===========================================================================
  // Input register
  // ===========================================================================
  logic                               beat_any_r;
  logic [SEG_COUNT-1:0][SEG_BITS-1:0] beat_data_r;

  // beat_any_r repeats the any-valid test of the decode input register in
  // nwl_rx, so that the data load needs no wire from the decode logic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_any_r <= 1'b0;
    end else begin
      beat_any_r <= i_seg_valid != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      if (i_seg_valid[seg]) begin
        beat_data_r[seg] <= i_seg_data[seg];
      end
    end
  end

  // ===========================================================================
  // Capture register
  // ===========================================================================
  // cap_len_r holds the same value as the len field of the lane stamp in
  // nwl_rx, loaded under the same lane valid
  logic [MAX_STARTS-1:0][WIN_LEN_BITS-1:0]                cap_len_r;
  logic [MAX_STARTS-1:0][    WIN_SEGS-1:0][SEG_COUNT-1:0] cap_src_r;
  logic [PEND_SLOTS-1:0]                                  cap_pend_use_r;
  logic [PEND_SLOTS-1:0][   SEG_COUNT-1:0]                cap_pend_load_r;
  logic [ SEG_COUNT-1:0][    SEG_BITS-1:0]                cap_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_pend_load_r <= '0;
    end else begin
      cap_pend_load_r <= i_pend_load;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_STARTS; lane++) begin
      if (i_lane_valid[lane]) begin
        cap_len_r[lane] <= i_lane_len[lane];
        cap_src_r[lane] <= i_lane_src[lane];
      end
    end
    if (i_lane_valid[0]) begin
      cap_pend_use_r <= i_pend_use;
    end
    if (beat_any_r) begin
      cap_data_r <= beat_data_r;
    end
  end

  // ===========================================================================
  // Pending data
  // ===========================================================================
  logic [PEND_SLOTS-1:0][SEG_BITS-1:0] pend_data_r;
  logic [PEND_SLOTS-1:0][SEG_BITS-1:0] pend_data_nxt;

  always_comb begin
    for (int slot = 0; slot < PEND_SLOTS; slot++) begin
      pend_data_nxt[slot] = pend_data_r[slot];
      if (cap_pend_load_r[slot] != '0) begin
        pend_data_nxt[slot] = '0;
        for (int seg = 0; seg < SEG_COUNT; seg++) begin
          pend_data_nxt[slot] = pend_data_nxt[slot]
                                | ({SEG_BITS{cap_pend_load_r[slot][seg]}} & cap_data_r[seg]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pend_data_r <= pend_data_nxt;
  end

  // ===========================================================================
  // Window assembly
  // ===========================================================================
  // Bytes at and past len are cleared, which also removes the unused tail of
  // the end segment
  always_comb begin
    for (int lane = 0; lane < MAX_STARTS; lane++) begin
      logic [WIN_SEGS-1:0][SEG_BITS-1:0] slots;
      for (int slot = 0; slot < WIN_SEGS; slot++) begin
        slots[slot] = '0;
        for (int seg = 0; seg < SEG_COUNT; seg++) begin
          slots[slot] = slots[slot] | ({SEG_BITS{cap_src_r[lane][slot][seg]}} & cap_data_r[seg]);
        end
      end
      if (lane == 0) begin
        for (int slot = 0; slot < PEND_SLOTS; slot++) begin
          slots[slot] = slots[slot] | ({SEG_BITS{cap_pend_use_r[slot]}} & pend_data_r[slot]);
        end
      end
      o_data[lane] = slots;
      for (int byte_index = 0; byte_index < WIN_BYTES; byte_index++) begin
        if ((WIN_LEN_BITS + 1)'(byte_index) >= {1'b0, cap_len_r[lane]}) begin
          o_data[lane][byte_index*8+:8] = '0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < MAX_STARTS; lane++) begin : g_lane_check
    a_lane_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lane_valid[lane] |-> ((i_lane_len[lane] != '0)
                              && (i_lane_len[lane] <= WIN_LEN_BITS'(WIN_BYTES))));

    for (genvar slot = 0; slot < WIN_SEGS; slot++) begin : g_slot_check
      a_lane_src_single :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lane_valid[lane] |-> $onehot0(
          i_lane_src[lane][slot]
      ));
    end
  end

  for (genvar slot = 0; slot < PEND_SLOTS; slot++) begin : g_pend_check
    a_pend_load_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_pend_load[slot]));
  end

  a_pend_use_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lane_valid[0] |-> (((i_pend_use + 1'b1) & i_pend_use) == '0));
`endif

endmodule
