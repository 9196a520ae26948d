// =============================================================================
// nwl_ext.sv : Eight pipelined field extractors
// =============================================================================

module nwl_ext
  import nwl_pkg::*;
(
    input  logic                                           i_clk,
    input  logic        [ REGION_BITS-1:0]                 i_region,
    input  logic        [REGION_BYTES-1:0]                 i_avail,
    input  nwl_uc_ext_t [ FIELD_COUNT-1:0]                 i_ext,
    output logic        [ FIELD_COUNT-1:0][FIELD_BITS-1:0] o_field,
    output logic        [ FIELD_COUNT-1:0]                 o_touch_unavail
);

  localparam int BYTE_BITS = 8;
  localparam int BYTE_SHIFT = $clog2(BYTE_BITS);
  localparam int STREAM_BITS = FIELD_BITS + REGION_BITS;
  localparam int END_BITS = BIT_OFF_BITS + 1;
  localparam int LAST_BITS = END_BITS - BYTE_SHIFT;
  localparam int FINE_BITS = 4;
  localparam int COARSE_BITS = 4;
  localparam int HALF_BITS = END_BITS - FINE_BITS - COARSE_BITS;
  localparam int HIGH_BITS = END_BITS - FINE_BITS;
  localparam int HALF_STEP = REGION_BITS / 2;
  localparam int TOP_LSB = STREAM_BITS - FIELD_BITS;

  // The stages shift by the field end b + w rather than by b, which leaves the
  // field right-aligned in the top word and saves a width shifter in cycle 5.
  // Ends past bit 511 (b + w up to 543) need a third last-stage choice of 512.
  localparam logic [HALF_BITS-1:0] HALF_0 = 2'd0;
  localparam logic [HALF_BITS-1:0] HALF_256 = 2'd1;
  localparam logic [HALF_BITS-1:0] HALF_512 = 2'd2;

  logic [STREAM_BITS-1:0]                   stream;
  logic [FIELD_COUNT-1:0][    END_BITS-1:0] field_end;
  logic [FIELD_COUNT-1:0][   LAST_BITS-1:0] last_byte;
  logic [FIELD_COUNT-1:0][REGION_BYTES-1:0] touched;

  logic [FIELD_COUNT-1:0][ STREAM_BITS-1:0] fine_nxt;
  logic [FIELD_COUNT-1:0][   HIGH_BITS-1:0] high_nxt;
  logic [FIELD_COUNT-1:0][  FIELD_BITS-1:0] mask_nxt;
  logic [FIELD_COUNT-1:0]                   touch_nxt;

  logic [FIELD_COUNT-1:0][ STREAM_BITS-1:0] fine_r;
  logic [FIELD_COUNT-1:0][   HIGH_BITS-1:0] high_r;
  logic [FIELD_COUNT-1:0][  FIELD_BITS-1:0] mask_r;
  logic [FIELD_COUNT-1:0]                   touch_r;

  logic [FIELD_COUNT-1:0][ STREAM_BITS-1:0] coarse;
  logic [FIELD_COUNT-1:0][  FIELD_BITS-1:0] top_word;

  // ===========================================================================
  // Cycle 4
  // ===========================================================================

  // Network order, byte 0 at the top, zero word below
  always_comb begin
    stream = '0;
    for (int j = 0; j < REGION_BYTES; j++) begin
      stream[TOP_LSB-(j+1)*BYTE_BITS+:BYTE_BITS] = i_region[j*BYTE_BITS+:BYTE_BITS];
    end
  end

  // First stage, steps of 1 bit
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      field_end[k] = END_BITS'(i_ext[k].bit_off) + END_BITS'(i_ext[k].width_m1) + END_BITS'(1'b1);
      fine_nxt[k]  = stream << field_end[k][FINE_BITS-1:0];
      high_nxt[k]  = field_end[k][END_BITS-1:FINE_BITS];
    end
  end

  // Width mask, zero when disabled
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      for (int i = 0; i < FIELD_BITS; i++) begin
        mask_nxt[k][i] = i_ext[k].en && (i <= int'(i_ext[k].width_m1));
      end
    end
  end

  // Touched bytes, clipped at byte 63
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      last_byte[k] = LAST_BITS'((END_BITS'(i_ext[k].bit_off) + END_BITS'(i_ext[k].width_m1)) >>
                                BYTE_SHIFT);
      for (int j = 0; j < REGION_BYTES; j++) begin
        touched[k][j] = (j >= int'(i_ext[k].bit_off[BIT_OFF_BITS-1:BYTE_SHIFT]))
                        && (j <= int'(last_byte[k]));
      end
      touch_nxt[k] = i_ext[k].en && |(touched[k] & ~i_avail);
    end
  end

  always_ff @(posedge i_clk) begin
    fine_r  <= fine_nxt;
    high_r  <= high_nxt;
    mask_r  <= mask_nxt;
    touch_r <= touch_nxt;
  end

  // ===========================================================================
  // Cycle 5
  // ===========================================================================

  // Second stage, steps of 16 bits
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      coarse[k] = fine_r[k] << {high_r[k][COARSE_BITS-1:0], FINE_BITS'(0)};
    end
  end

  // Last stage, 0, 256 or 512 bits
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      case (high_r[k][HIGH_BITS-1:COARSE_BITS])
        HALF_0:   top_word[k] = coarse[k][TOP_LSB+:FIELD_BITS];
        HALF_256: top_word[k] = coarse[k][TOP_LSB-HALF_STEP+:FIELD_BITS];
        HALF_512: top_word[k] = coarse[k][TOP_LSB-2*HALF_STEP+:FIELD_BITS];
        default:  top_word[k] = '0;
      endcase
      o_field[k] = top_word[k] & mask_r[k];
    end
  end

  assign o_touch_unavail = touch_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar k = 0; k < FIELD_COUNT; k++) begin : g_field_check
    // Disabled field neither reads nor touches
    a_disabled_quiet :
    assert property (@(posedge i_clk) !i_ext[k].en |-> ((mask_nxt[k] == '0) && !touch_nxt[k]));

    // Field end never reaches the unused last-stage code
    a_end_range :
    assert property (@(posedge i_clk) int'(field_end[k]) < REGION_BITS + FIELD_BITS);

    // Enabled field touches one to five bytes
    a_touch_span :
    assert property (@(posedge i_clk) i_ext[k].en |-> ($countones(touched[k]) inside {[1 : 5]}));
  end
`endif

endmodule
