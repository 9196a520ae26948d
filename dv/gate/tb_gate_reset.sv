// =============================================================================
// tb_gate_reset.sv : Control outputs known after reset from X
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset;
  import nwl_pkg::*;

  localparam int HALF_PERIOD_PS = 1563;
  localparam int RESET_CYCLES = 2;
  localparam int RUN_CYCLES = 200;
  localparam int APB_TIMEOUT = 16;

  localparam int REG_LAST = 12'h0E8;

  logic                                        clk;
  logic                                        rst_n;
  logic        [SEG_COUNT-1:0]                 seg_valid;
  logic        [SEG_COUNT-1:0]                 seg_start;
  logic        [SEG_COUNT-1:0]                 seg_end;
  logic        [SEG_COUNT-1:0][EMPTY_BITS-1:0] seg_empty;
  logic        [SEG_COUNT-1:0]                 seg_error;
  logic        [SEG_COUNT-1:0][ PORT_BITS-1:0] seg_port;
  logic        [SEG_COUNT-1:0][  SEG_BITS-1:0] seg_data;
  logic        [          1:0]                 res_valid;
  logic                                        res_ready;
  nwl_result_t [          1:0]                 res;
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
  logic                                        irq;
  logic                                        commit;
  logic                                        commit_done;

  int                                          cycle;
  int                                          errors;
  int                                          reset_cycles;
  bit                                          x_idle;

  nwl_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_seg_valid  (seg_valid),
      .i_seg_start  (seg_start),
      .i_seg_end    (seg_end),
      .i_seg_empty  (seg_empty),
      .i_seg_error  (seg_error),
      .i_seg_port   (seg_port),
      .i_seg_data   (seg_data),
      .o_res_valid  (res_valid),
      .i_res_ready  (res_ready),
      .o_res        (res),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .i_commit     (commit),
      .o_commit_done(commit_done)
  );

  // ===========================================================================
  // Clock and cycle count
  // ===========================================================================
  initial begin
    clk = 1'b0;
    forever begin
      #(HALF_PERIOD_PS) clk = ~clk;
    end
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
    end
  end

  // ===========================================================================
  // Checks, sampled before each rising edge
  // ===========================================================================
  task automatic fail(input string what);
    $display("ERROR cycle %0d: %s", cycle, what);
    errors = errors + 1;
  endtask

  task automatic check_known;
    if ($isunknown(res_valid)) fail($sformatf("o_res_valid is %b", res_valid));
    if ($isunknown(pready)) fail($sformatf("o_pready is %b", pready));
    if ($isunknown(pslverr)) fail($sformatf("o_pslverr is %b", pslverr));
    if ($isunknown(irq)) fail($sformatf("o_irq is %b", irq));
    if ($isunknown(commit_done)) fail($sformatf("o_commit_done is %b", commit_done));
    if (res_valid[0] === 1'b1 && $isunknown(res[0])) fail("o_res[0] unknown while valid");
    if (res_valid[1] === 1'b1 && $isunknown(res[1])) fail("o_res[1] unknown while valid");
    if (psel && penable && !pwrite && pready === 1'b1 && $isunknown(prdata))
      fail($sformatf("o_prdata is %h at the end of a read", prdata));
  endtask

  task automatic check_reset_values;
    if (res_valid !== 2'b00) fail($sformatf("o_res_valid %b in reset", res_valid));
    if (pready !== 1'b0) fail($sformatf("o_pready %b in reset", pready));
    if (pslverr !== 1'b0) fail($sformatf("o_pslverr %b in reset", pslverr));
    if (irq !== 1'b0) fail($sformatf("o_irq %b in reset", irq));
    if (commit_done !== 1'b0) fail($sformatf("o_commit_done %b in reset", commit_done));
  endtask

  // Fields that the block ignores, unknown with +x_idle
  task automatic drive_idle;
    seg_valid = '0;
    seg_start = x_idle ? 'x : '0;
    seg_end   = x_idle ? 'x : '0;
    seg_empty = x_idle ? 'x : '0;
    seg_error = x_idle ? 'x : '0;
    seg_port  = x_idle ? 'x : '0;
    seg_data  = x_idle ? 'x : '0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = x_idle ? 'x : 1'b0;
    paddr     = x_idle ? 'x : '0;
    pwdata    = x_idle ? 'x : '0;
    pstrb     = x_idle ? 'x : '0;
    pprot     = x_idle ? 'x : '0;
  endtask

  // Register map (Interface Specification, section 5.2)
  function automatic bit reg_mapped(input int offset);
    return (offset <= 12'h03C) || (offset >= 12'h040 && offset <= 12'h070)
        || (offset >= 12'h080 && offset <= 12'h0B0) || (offset >= 12'h0C0);
  endfunction

  function automatic logic [31:0] reg_reset(input int offset);
    case (offset)
      12'h000: return 32'h4E574C50;
      12'h004: return 32'h00030000;
      12'h00C: return 32'h00000002;
      12'h028: return 32'h00000002;
      default: return 32'h00000000;
    endcase
  endfunction

  // Next cycle, inputs changed and outputs checked half a period after the edge
  task automatic step;
    @(posedge clk);
    #(HALF_PERIOD_PS);
    check_known();
  endtask

  task automatic apb_read(input logic [11:0] address, input logic [31:0] expected);
    int waited;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = address;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    step();
    penable = 1'b1;
    check_known();
    waited = 0;
    while (pready !== 1'b1 && waited < APB_TIMEOUT) begin
      step();
      waited++;
    end
    if (pready !== 1'b1) fail($sformatf("no o_pready for the read of %h", address));
    else if (pslverr !== 1'b0 || prdata !== expected)
      fail($sformatf(
           "read of %h gave %h, error %b, reset value %h", address, prdata, pslverr, expected));
    step();
    drive_idle();
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // A run with +reset_cycles=0 shows that the checks see unknown outputs
  initial begin
    errors = 0;
    x_idle = $test$plusargs("x_idle");
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = RESET_CYCLES;
    rst_n     = 1'b0;
    res_ready = 1'b1;
    commit    = 1'b0;
    drive_idle();

    // Reset cycles, outputs low from the second
    repeat (reset_cycles) begin
      @(posedge clk);
      #(HALF_PERIOD_PS);
      check_reset_values();
    end
    rst_n = 1'b1;

    // Quiet cycles out of reset
    repeat (RUN_CYCLES) begin
      step();
      if (cycle == reset_cycles + 1 && commit_done !== 1'b1) begin
        fail($sformatf("o_commit_done %b in the second cycle after reset", commit_done));
      end
    end

    // Every register read back at its reset value
    for (int offset = 0; offset <= REG_LAST; offset += 4) begin
      if (reg_mapped(offset)) apb_read(12'(offset), reg_reset(offset));
    end
    repeat (4) step();

    if (errors == 0) $display("TEST PASSED after %0d cycles", cycle);
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
