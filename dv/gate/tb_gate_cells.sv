// =============================================================================
// tb_gate_cells.sv : Flop cell models in a register pipeline
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_cells;

  localparam int HALF_PERIOD_PS = 1563;
  localparam int WIDTH = 64;
  localparam int DEPTH = 10;
  localparam int RUN_CYCLES = 200;
  localparam int REPORT_LIMIT = 10;
  localparam int WORD_BITS = 32;

  logic             clk = 1'b0;
  logic [WIDTH-1:0] data_in = '0;
  logic [WIDTH-1:0] data_out;
  logic [WIDTH-1:0] expect_q [DEPTH];
  int               errors = 0;

  always #HALF_PERIOD_PS clk = ~clk;

  // ===========================================================================
  // Pipeline of flop cells
  // ===========================================================================
  // Each D is the Q of the stage before, directly or through one buffer or
  // inverter, so a model whose output update races with the next flop's
  // sample shows up here. The stages hold the flop that synthesis places
  // (DFFHQx4) and the inverting flops of the library, and every group of
  // five inverts an even number of times.
  localparam int GROUP = 5;

  if (DEPTH % GROUP != 0) begin : g_depth_check
    $error("DEPTH must be a multiple of GROUP");
  end

  wire [WIDTH-1:0] stage_q[DEPTH+1];
  wire [WIDTH-1:0] stage_d[DEPTH];

  assign stage_q[0] = data_in;

  for (genvar stage = 0; stage < DEPTH; stage++) begin : g_stage
    for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
      if (stage % GROUP == 0) begin : g_qn1
        assign stage_d[stage][bit_index] = stage_q[stage][bit_index];
        DFFHQNx1_ASAP7_75t_R u_flop (
            .CLK(clk),
            .D  (stage_d[stage][bit_index]),
            .QN (stage_q[stage+1][bit_index])
        );
      end else if (stage % GROUP == 1) begin : g_qn2
        assign stage_d[stage][bit_index] = stage_q[stage][bit_index];
        DFFHQNx2_ASAP7_75t_R u_flop (
            .CLK(clk),
            .D  (stage_d[stage][bit_index]),
            .QN (stage_q[stage+1][bit_index])
        );
      end else if (stage % GROUP == 2) begin : g_qn3
        BUFx2_ASAP7_75t_R u_buffer (
            .A(stage_q[stage][bit_index]),
            .Y(stage_d[stage][bit_index])
        );
        DFFHQNx3_ASAP7_75t_R u_flop (
            .CLK(clk),
            .D  (stage_d[stage][bit_index]),
            .QN (stage_q[stage+1][bit_index])
        );
      end else if (stage % GROUP == 3) begin : g_q4_inverted
        INVx1_ASAP7_75t_R u_inverter (
            .A(stage_q[stage][bit_index]),
            .Y(stage_d[stage][bit_index])
        );
        DFFHQx4_ASAP7_75t_R u_flop (
            .CLK(clk),
            .D  (stage_d[stage][bit_index]),
            .Q  (stage_q[stage+1][bit_index])
        );
      end else begin : g_q4
        assign stage_d[stage][bit_index] = stage_q[stage][bit_index];
        DFFHQx4_ASAP7_75t_R u_flop (
            .CLK(clk),
            .D  (stage_d[stage][bit_index]),
            .Q  (stage_q[stage+1][bit_index])
        );
      end
    end
  end

  assign data_out = stage_q[DEPTH];

  // ===========================================================================
  // Reference
  // ===========================================================================
  always @(posedge clk) begin
    expect_q[0] <= data_in;
    for (int stage = 1; stage < DEPTH; stage++) begin
      expect_q[stage] <= expect_q[stage-1];
    end
  end

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================
  initial begin
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      if ((cycle > DEPTH) && (data_out !== expect_q[DEPTH-1])) begin
        errors++;
        if (errors <= REPORT_LIMIT) begin
          $display("ERROR cycle %0d: Q %h, expected %h", cycle, data_out, expect_q[DEPTH-1]);
        end
      end
      for (int word = 0; word < WIDTH / WORD_BITS; word++) begin
        data_in[word*WORD_BITS+:WORD_BITS] = $urandom;
      end
    end
    $display("checks %0d, errors %0d", RUN_CYCLES - DEPTH - 1, errors);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
