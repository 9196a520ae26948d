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
  localparam int END_BITS = BIT_OFF_BITS + 1;
  localparam int LAST_BITS = END_BITS - BYTE_SHIFT;
  localparam int FINE_BITS = 4;
  localparam int COARSE_BITS = 4;
  localparam int HALF_BITS = END_BITS - FINE_BITS - COARSE_BITS;
  localparam int HIGH_BITS = END_BITS - FINE_BITS;
  localparam int HALF_STEP = REGION_BITS / 2;
  localparam int WORD_BITS = 1 << FINE_BITS;
  localparam int COARSE_SPAN = ((1 << COARSE_BITS) - 1) * WORD_BITS;
  localparam int STREAM_BITS = FIELD_BITS + REGION_BITS + FIELD_BITS;
  localparam int REGION_LSB = FIELD_BITS;
  localparam int SLICE_BITS = FIELD_BITS + WORD_BITS - 1;
  localparam int WINDOW_BITS = SLICE_BITS + COARSE_SPAN;
  localparam int LIMIT_BITS = $clog2(SLICE_BITS);

  // The stages shift by the field end b + w rather than by b, which leaves the
  // field right-aligned in the top word and saves a width shifter. Cycle 4
  // shifts by the end's upper bits and registers only the 47 bits that can
  // hold the field. Ends past bit 511 (b + w up to 543) need a third half-step
  // choice of 512 and read the zero word below the region.
  localparam logic [HALF_BITS-1:0] HALF_0 = 2'd0;
  localparam logic [HALF_BITS-1:0] HALF_256 = 2'd1;
  localparam logic [HALF_BITS-1:0] HALF_512 = 2'd2;

  logic [STREAM_BITS-1:0]                   stream;
  logic [FIELD_COUNT-1:0][    END_BITS-1:0] field_end;
  logic [FIELD_COUNT-1:0][   HIGH_BITS-1:0] high;
  logic [FIELD_COUNT-1:0][ STREAM_BITS-1:0] half;
  logic [FIELD_COUNT-1:0][ WINDOW_BITS-1:0] window;
  logic [FIELD_COUNT-1:0][ WINDOW_BITS-1:0] coarse;
  logic [FIELD_COUNT-1:0][  LIMIT_BITS-1:0] limit;
  logic [FIELD_COUNT-1:0][  SLICE_BITS-1:0] mask;
  logic [FIELD_COUNT-1:0][   LAST_BITS-1:0] last_byte;
  logic [FIELD_COUNT-1:0][REGION_BYTES-1:0] touched;

  logic [FIELD_COUNT-1:0][  SLICE_BITS-1:0] slice_nxt;
  logic [FIELD_COUNT-1:0][   FINE_BITS-1:0] fine_nxt;
  logic [FIELD_COUNT-1:0]                   touch_nxt;

  logic [FIELD_COUNT-1:0][  SLICE_BITS-1:0] slice_r;
  logic [FIELD_COUNT-1:0][   FINE_BITS-1:0] fine_r;
  logic [FIELD_COUNT-1:0]                   touch_r;

  logic [FIELD_COUNT-1:0][  SLICE_BITS-1:0] fine;

  // ===========================================================================
  // Cycle 4
  // ===========================================================================

  // Network order, byte 0 at the top, a zero word on each side
  always_comb begin
    stream = '0;
    for (int j = 0; j < REGION_BYTES; j++) begin
      stream[REGION_LSB+REGION_BITS-(j+1)*BYTE_BITS+:BYTE_BITS] = i_region[j*BYTE_BITS+:BYTE_BITS];
    end
  end

  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      field_end[k] = END_BITS'(i_ext[k].bit_off) + END_BITS'(i_ext[k].width_m1) + END_BITS'(1'b1);
      high[k]      = field_end[k][END_BITS-1:FINE_BITS];
      fine_nxt[k]  = field_end[k][FINE_BITS-1:0];
    end
  end

  // First coarse stage, 0, 256 or 512 bits
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      case (high[k][HIGH_BITS-1:COARSE_BITS])
        HALF_0:   half[k] = stream;
        HALF_256: half[k] = stream << HALF_STEP;
        HALF_512: half[k] = stream << (2 * HALF_STEP);
        default:  half[k] = '0;
      endcase
      window[k] = half[k][STREAM_BITS-1-:WINDOW_BITS];
    end
  end

  // Second coarse stage, steps of 16 bits
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      coarse[k] = window[k] << {high[k][COARSE_BITS-1:0], FINE_BITS'(0)};
    end
  end

  // Width mask, zero when disabled. Slice bit t holds field bit t + fine - 15,
  // so the field's top bit is slice bit 15 + width_m1 - fine.
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      limit[k] = LIMIT_BITS'(WORD_BITS - 1) + LIMIT_BITS'(i_ext[k].width_m1)
          - LIMIT_BITS'(fine_nxt[k]);
      for (int t = 0; t < SLICE_BITS; t++) begin
        mask[k][t] = i_ext[k].en && (t <= int'(limit[k]));
      end
      slice_nxt[k] = coarse[k][WINDOW_BITS-1-:SLICE_BITS] & mask[k];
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
    slice_r <= slice_nxt;
    fine_r  <= fine_nxt;
    touch_r <= touch_nxt;
  end

  // ===========================================================================
  // Cycle 5
  // ===========================================================================

  // Fine stage, steps of 1 bit
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      fine[k]    = slice_r[k] << fine_r[k];
      o_field[k] = fine[k][SLICE_BITS-1-:FIELD_BITS];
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
    assert property (@(posedge i_clk) !i_ext[k].en |-> ((slice_nxt[k] == '0) && !touch_nxt[k]));

    // Field end never reaches the unused half-step code
    a_end_range :
    assert property (@(posedge i_clk) int'(field_end[k]) < REGION_BITS + FIELD_BITS);

    // The kept slice bits end at the top of the slice for a 32-bit field
    a_limit_range :
    assert property (@(posedge i_clk) int'(limit[k]) < SLICE_BITS);

    // Enabled field touches one to five bytes
    a_touch_span :
    assert property (@(posedge i_clk) i_ext[k].en |-> ($countones(touched[k]) inside {[1 : 5]}));
  end
`endif

endmodule
