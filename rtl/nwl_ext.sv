// =============================================================================
// nwl_ext.sv : Eight pipelined field extractors and strided gather
// =============================================================================

module nwl_ext
  import nwl_pkg::*;
(
    input  logic                                             i_clk,
    input  logic        [   REGION_BITS-1:0]                 i_region,
    input  logic        [  REGION_BYTES-1:0]                 i_avail,
    input  nwl_uc_ext_t [   FIELD_COUNT-1:0]                 i_ext,
    input  nwl_stride_e                                      i_stride,
    input  logic        [FIELD_SEL_BITS-1:0]                 i_stride_field,
    output logic        [   FIELD_COUNT-1:0][FIELD_BITS-1:0] o_field,
    output logic        [   FIELD_COUNT-1:0]                 o_touch_unavail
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
  localparam int PHASE_BITS = 4;
  localparam int PHASE_SPAN = 1 << PHASE_BITS;
  localparam int PHASE_COUNT = REGION_BITS / PHASE_SPAN;
  localparam int STEP_SHIFT_BITS = BIT_OFF_BITS - PHASE_BITS;
  localparam logic [FINE_BITS-1:0] FINE_PASS = FINE_BITS'(WORD_BITS - 1);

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
          - LIMIT_BITS'(field_end[k][FINE_BITS-1:0]);
      for (int t = 0; t < SLICE_BITS; t++) begin
        mask[k][t] = i_ext[k].en && (t <= int'(limit[k]));
      end
    end
  end

  logic [BIT_OFF_BITS-1:0] stride_bit_off;
  logic [  WIDTH_BITS-1:0] stride_width_m1;
  logic                    stride_en;
  logic [ FIELD_COUNT-1:0] strided;
  logic [ REGION_BITS-1:0] region_net;
  logic [ PHASE_COUNT-1:0] phase;
  logic [ PHASE_COUNT-1:0] phase_shifted;
  logic [  FIELD_BITS-1:0] taps_four;
  logic [  FIELD_BITS-1:0] taps_eight;
  logic [  FIELD_BITS-1:0] taps;
  logic [  FIELD_BITS-1:0] gathered;

  // Strided field
  always_comb begin
    stride_bit_off  = i_ext[i_stride_field].bit_off;
    stride_width_m1 = i_ext[i_stride_field].width_m1;
    stride_en       = i_ext[i_stride_field].en;
    for (int k = 0; k < FIELD_COUNT; k++) begin
      strided[k] = (i_stride != STRIDE_NONE) && (int'(i_stride_field) == k);
    end
  end

  // Region bit p in network order, so that bit i of a strided value is region_net[b + 8Si]
  always_comb begin
    for (int p = 0; p < REGION_BITS; p++) begin
      region_net[p] = i_region[(p/BYTE_BITS)*BYTE_BITS+BYTE_BITS-1-(p%BYTE_BITS)];
    end
  end

  // Region bits b[3:0] + 16m, then shifted down by b[8:4]. Every stride is a
  // multiple of 16 bits, so the taps of all three lie in this one vector.
  always_comb begin
    for (int m = 0; m < PHASE_COUNT; m++) begin
      phase[m] = region_net[m*PHASE_SPAN+int'(stride_bit_off[PHASE_BITS-1:0])];
    end
    phase_shifted = phase >> stride_bit_off[BIT_OFF_BITS-1-:STEP_SHIFT_BITS];
  end

  // Fixed taps per stride, then the width mask
  always_comb begin
    taps_four  = '0;
    taps_eight = '0;
    for (int i = 0; i < PHASE_COUNT / 2; i++) begin
      taps_four[i] = phase_shifted[2*i];
    end
    for (int i = 0; i < PHASE_COUNT / 4; i++) begin
      taps_eight[i] = phase_shifted[4*i];
    end
    case (i_stride)
      STRIDE_TWO:   taps = FIELD_BITS'(phase_shifted);
      STRIDE_FOUR:  taps = taps_four;
      STRIDE_EIGHT: taps = taps_eight;
      default:      taps = '0;
    endcase
    for (int i = 0; i < FIELD_BITS; i++) begin
      gathered[i] = taps[i] && stride_en && (i <= int'(stride_width_m1));
    end
  end

  // The gathered value enters the slice of its field with a fine shift that
  // passes it straight through, so it needs no flops of its own
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      slice_nxt[k] = coarse[k][WINDOW_BITS-1-:SLICE_BITS] & mask[k];
      fine_nxt[k]  = field_end[k][FINE_BITS-1:0];
      if (strided[k]) begin
        slice_nxt[k] = SLICE_BITS'(gathered);
        fine_nxt[k]  = FINE_PASS;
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
      touch_nxt[k] = i_ext[k].en && !strided[k] && |(touched[k] & ~i_avail);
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

    // Strided field never touches a byte
    a_stride_quiet :
    assert property (@(posedge i_clk) strided[k] |-> !touch_nxt[k]);
  end

  // Gathered bits stop at the width and at the last tap of the stride
  a_gather_width :
  assert property (@(posedge i_clk) (gathered >> stride_width_m1) <= FIELD_BITS'(1));

  a_gather_taps :
  assert property (@(posedge i_clk)
    ((i_stride != STRIDE_FOUR) || (taps[FIELD_BITS-1:PHASE_COUNT/2] == '0))
      && ((i_stride != STRIDE_EIGHT) || (taps[FIELD_BITS-1:PHASE_COUNT/4] == '0)));
`endif

endmodule
