// =============================================================================
// nwl_ram_sp.sv : One-port synchronous RAM wrapper
// =============================================================================

module nwl_ram_sp #(
  parameter int DEPTH = 16,
  parameter int WIDTH = 384,
  localparam int ADDR_BITS = $clog2(DEPTH)
) (
  input  logic                 i_clk,
  input  logic                 i_en,
  input  logic                 i_we,
  input  logic [ADDR_BITS-1:0] i_addr,
  input  logic [WIDTH-1:0]     i_wdata,
  output logic [WIDTH-1:0]     o_rdata
);

  // ===========================================================================
  // Behavioral model, replaced by a macro in synthesis
  // ===========================================================================
  logic [WIDTH-1:0] mem_r [DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Test backdoor
  // ===========================================================================
  // Flips one stored bit; used only by testbenches for error injection.
  function automatic void backdoor_flip(input int addr, input int bit_index);
    mem_r[addr][bit_index] = ~mem_r[addr][bit_index];
  endfunction

  function automatic logic [WIDTH-1:0] backdoor_read(input int addr);
    return mem_r[addr];
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_addr_range: assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule
