// =============================================================================
// tb_fv_nwl_bus.sv : Random segment bus source
// =============================================================================

module tb_fv_nwl_bus
  import nwl_pkg::*;
#(
    parameter bit CONTRACT = 1'b1
) (
    output logic [SEG_COUNT-1:0]                 o_seg_valid,
    output logic [SEG_COUNT-1:0]                 o_seg_start,
    output logic [SEG_COUNT-1:0]                 o_seg_end,
    output logic [SEG_COUNT-1:0][EMPTY_BITS-1:0] o_seg_empty,
    output logic [SEG_COUNT-1:0]                 o_seg_error,
    output logic [SEG_COUNT-1:0][ PORT_BITS-1:0] o_seg_port,
    output logic [SEG_COUNT-1:0][  SEG_BITS-1:0] o_seg_data
);

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int BEAT_STARTS = 2;
  localparam int DEFICIT_LIMIT = 16;
  localparam int BLOCK_MIN = 8;
  localparam int BLOCK_MAX = 40;
  localparam int PAUSE_MAX = 9;
  localparam int QUIET_MIN = 300;
  localparam int QUIET_MAX = 600;
  localparam int LONG_SEGS = 12;
  localparam int SEG_WORDS = SEG_BITS / 32;

  // ===========================================================================
  // Traffic state
  // ===========================================================================
  // A block runs at the start rate its mode allows and a pause sends no
  // start. The deficit follows the contract harness, from reset.
  typedef enum int {
    MODE_DENSE,
    MODE_MIXED,
    MODE_BREAK
  } mode_e;

  bit     open;
  int     segs_left;
  int     packet_segs;
  int     deficit;
  int     block_left;
  int     pause_left;
  mode_e  mode;
  longint starts;
  longint beats;

  // ===========================================================================
  // Segment fields
  // ===========================================================================
  function automatic logic [SEG_BITS-1:0] random_data();
    logic [SEG_BITS-1:0] data;
    for (int word = 0; word < SEG_WORDS; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  // 64-byte frames in a dense block, up to 224 bytes in a mixed one, and in
  // a break block anything from one segment to a long packet
  function automatic int random_length();
    case (mode)
      MODE_DENSE: return 2;
      MODE_MIXED: return int'($urandom_range(2, 7));
      default: begin
        case ($urandom_range(
            0, 3
        ))
          0:       return 1;
          1:       return int'($urandom_range(2, 4));
          2:       return int'($urandom_range(5, LONG_SEGS));
          default: return 2;
        endcase
      end
    endcase
  endfunction

  task automatic emit(input int seg, input bit start, input bit last);
    o_seg_valid[seg] = 1'b1;
    o_seg_start[seg] = start;
    o_seg_end[seg]   = last;
    o_seg_error[seg] = $urandom_range(0, 99) == 0;
    o_seg_port[seg]  = PORT_BITS'($urandom_range(0, PORT_COUNT - 1));
    o_seg_data[seg]  = random_data();
    // Packets of two segments stay at 64 bytes or more outside a break block
    if (last && ((packet_segs > 2) || (mode == MODE_BREAK))) begin
      o_seg_empty[seg] = EMPTY_BITS'($urandom());
    end
  endtask

  // ===========================================================================
  // Beat
  // ===========================================================================
  task automatic next_phase();
    if (block_left > 0) begin
      block_left--;
    end else if (pause_left > 0) begin
      pause_left--;
    end else begin
      block_left = int'($urandom_range(BLOCK_MIN, BLOCK_MAX));
      pause_left = int'($urandom_range(0, PAUSE_MAX));
      // Now and then a long quiet, in which every count must drain
      if (!CONTRACT && ($urandom_range(0, 31) == 0)) begin
        pause_left = int'($urandom_range(QUIET_MIN, QUIET_MAX));
      end
      case ($urandom_range(
          0, 5
      ))
        0, 1:    mode = MODE_DENSE;
        2, 3:    mode = MODE_MIXED;
        default: mode = CONTRACT ? MODE_MIXED : MODE_BREAK;
      endcase
    end
  endtask

  // The start budget of a beat keeps the two rate rules under the contract,
  // and reaches past them in a break block otherwise
  function automatic int start_budget();
    int budget;
    if (block_left == 0) begin
      return 0;
    end
    if (CONTRACT || (mode != MODE_BREAK)) begin
      budget = BEAT_STARTS + DEFICIT_LIMIT - deficit;
      return (budget > MAX_STARTS) ? MAX_STARTS : budget;
    end
    return int'($urandom_range(0, SEG_COUNT));
  endfunction

  task automatic drive(input bit reset);
    int budget;
    int count;
    next_phase();
    budget      = start_budget();
    count       = 0;
    o_seg_valid = '0;
    o_seg_start = '0;
    o_seg_end   = '0;
    o_seg_empty = '0;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      bit idle;
      idle = (mode != MODE_DENSE) && ($urandom_range(0, 15) == 0);
      if (open && !idle) begin
        // Starts inside an open packet only in a break block
        if ((mode == MODE_BREAK) && (count < budget) && ($urandom_range(0, 7) == 0)) begin
          segs_left   = random_length();
          packet_segs = segs_left;
          count++;
          emit(seg, 1'b1, segs_left == 1);
        end else begin
          emit(seg, 1'b0, segs_left == 1);
        end
        segs_left--;
        open = segs_left > 0;
      end else if (!open && !idle && (count < budget)) begin
        segs_left   = random_length();
        packet_segs = segs_left;
        count++;
        emit(seg, 1'b1, segs_left == 1);
        segs_left--;
        open = segs_left > 0;
      end else if (!open && (mode == MODE_BREAK) && ($urandom_range(0, 15) == 0)) begin
        emit(seg, 1'b0, $urandom_range(0, 1) != 0);
      end
    end

    // Deficit after the beat, as the contract harness counts it
    if (reset) begin
      deficit = 0;
    end else begin
      deficit = deficit + count - BEAT_STARTS;
      if (deficit < 0) begin
        deficit = 0;
      end
      starts = starts + longint'(count);
      beats++;
    end
  endtask

  task automatic start();
    o_seg_valid = '0;
    o_seg_start = '0;
    o_seg_end   = '0;
    o_seg_empty = '0;
    o_seg_error = '0;
    o_seg_port  = '0;
    o_seg_data  = '0;
    open        = 1'b0;
    segs_left   = 0;
    packet_segs = 0;
    deficit     = 0;
    block_left  = 0;
    pause_left  = 0;
    mode        = MODE_DENSE;
    starts      = 0;
    beats       = 0;
  endtask

endmodule
