// =============================================================================
// fakeram7_64x28.sv : Simulation model of the ASAP7 fakeram7_64x28 macro
// =============================================================================

// Port names follow the PDK macro, so the model replaces it pin for pin. The
// Liberty file gives the read data only as a rising-edge arc of clk, so the
// model defines the least it can. The read data is valid after a clock edge
// with ce_in high and we_in low, and X after any other edge, a write
// included. The array is written from a plain always block, because the
// wrapper backdoor also writes it from its own process.
module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  localparam int DEPTH = 64;

  logic [27:0] mem_r[DEPTH];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
  end

  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_r[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // ===========================================================================
  // Test backdoor
  // ===========================================================================
  function automatic void backdoor_flip(input int addr, input int bit_index);
    mem_r[addr][bit_index] = ~mem_r[addr][bit_index];
  endfunction

endmodule
