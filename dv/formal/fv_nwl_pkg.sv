// =============================================================================
// fv_nwl_pkg.sv : Constants and functions shared by the formal harnesses
// =============================================================================

package fv_nwl_pkg;
  import nwl_pkg::*;

  localparam logic [GAP_BITS-1:0] GAP_MAX = '1;

  // Packets from dispatch to the exit of the last step, two engines of twelve
  // steps, each step with its output register
  localparam int STEPS_HELD_MAX = ENGINE_COUNT * (STEP_CYCLES * STEP_COUNT + 1);

  // ===========================================================================
  // Saturating gap sum
  // ===========================================================================
  function automatic logic [GAP_BITS-1:0] gap_sum(
      input logic [GAP_BITS-1:0] base, input logic [GAP_BITS-1:0] extra, input logic [1:0] lost);
    logic [GAP_BITS+1:0] total;
    total = (GAP_BITS + 2)'(base) + (GAP_BITS + 2)'(extra) + (GAP_BITS + 2)'(lost);
    return (total > (GAP_BITS + 2)'(GAP_MAX)) ? GAP_MAX : total[GAP_BITS-1:0];
  endfunction

  // ===========================================================================
  // Numbering rule
  // ===========================================================================
  // A window follows the one before it by one plus its gap
  function automatic logic seq_follows(input logic [SEQ_BITS-1:0] prev_seq,
                                       input logic [SEQ_BITS-1:0] next_seq,
                                       input logic [GAP_BITS-1:0] next_gap);
    return next_seq == prev_seq + SEQ_BITS'(1) + SEQ_BITS'(next_gap);
  endfunction

endpackage
