// =============================================================================
// nwl_tb_if.sv : Top-level testbench signal bundle
// =============================================================================

interface nwl_tb_if
  import nwl_pkg::*;
(
    input logic clk
);

  // Reset
  logic                                        rst_n;

  // Segment bus
  logic        [SEG_COUNT-1:0]                 seg_valid;
  logic        [SEG_COUNT-1:0]                 seg_start;
  logic        [SEG_COUNT-1:0]                 seg_end;
  logic        [SEG_COUNT-1:0][EMPTY_BITS-1:0] seg_empty;
  logic        [SEG_COUNT-1:0]                 seg_error;
  logic        [SEG_COUNT-1:0][ PORT_BITS-1:0] seg_port;
  logic        [SEG_COUNT-1:0][  SEG_BITS-1:0] seg_data;

  // Result stream
  logic        [          1:0]                 res_valid;
  logic                                        res_ready;
  nwl_result_t [          1:0]                 res;

  // APB
  logic                                        psel;
  logic                                        penable;
  logic                                        pwrite;
  logic        [         11:0]                 paddr;
  logic        [         31:0]                 pwdata;
  logic        [          3:0]                 pstrb;
  logic        [          2:0]                 pprot;
  logic                                        pready;
  logic        [         31:0]                 prdata;
  logic                                        pslverr;

  // Interrupt and commit
  logic                                        irq;
  logic                                        commit;
  logic                                        commit_done;

  // Microcode bit flip through the RAM backdoor, made on a rising flip_req
  logic                                        flip_req;
  int                                          flip_step;
  int                                          flip_bank;
  int                                          flip_engine;
  int                                          flip_index;
  int                                          flip_bit;

  // Flip case for the cover points: counted per flip, held until the next
  int                                          flip_count;
  logic                                        flip_double;
  logic                                        flip_code;

  // Quiet inputs until the first cycle is driven
  function automatic void quiet();
    rst_n     = 1'b0;
    seg_valid = '0;
    seg_start = '0;
    seg_end   = '0;
    seg_empty = '0;
    seg_error = '0;
    seg_port  = '0;
    seg_data  = '0;
    res_ready = 1'b0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;
    commit    = 1'b0;
  endfunction

endinterface
