// =============================================================================
// nwl_ram_tp.sv : One-read one-write synchronous RAM wrapper
// =============================================================================

module nwl_ram_tp #(
  parameter int DEPTH = 8,
  parameter int WIDTH = 64,
  localparam int ADDR_BITS = $clog2(DEPTH)
) (
  input  logic                 i_clk,
  input  logic                 i_wr_en,
  input  logic [ADDR_BITS-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]     i_wr_data,
  input  logic                 i_rd_en,
  input  logic [ADDR_BITS-1:0] i_rd_addr,
  output logic [WIDTH-1:0]     o_rd_data
);

  // ===========================================================================
  // Behavioral model, replaced by a macro in synthesis
  // ===========================================================================
  logic [WIDTH-1:0] mem_r [DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  // A read of the address written in the same cycle returns the old data
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= mem_r[i_rd_addr];
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Test backdoor
  // ===========================================================================
  function automatic void backdoor_flip(input int addr, input int bit_index);
    mem_r[addr][bit_index] = ~mem_r[addr][bit_index];
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_wr_range: assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH));
  a_rd_range: assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH));
`endif

endmodule
