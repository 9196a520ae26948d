// =============================================================================
// nwl_secded_enc.sv : Hsiao (72,64) code bits of one chunk
// =============================================================================

module nwl_secded_enc
  import nwl_pkg::*;
(
    input  logic [UC_CHUNK_BITS-1:0] i_data,
    output logic [ UC_CODE_BITS-1:0] o_code
);

  // ===========================================================================
  // Parity matrix
  // ===========================================================================
  function automatic logic [UC_CODE_BITS-1:0][UC_CHUNK_BITS-1:0] code_rows();
    logic [ UC_CODE_BITS-1:0][UC_CHUNK_BITS-1:0] rows;
    logic [UC_CHUNK_BITS-1:0][ UC_CODE_BITS-1:0] columns;
    columns = secded_columns();
    for (int code_bit = 0; code_bit < UC_CODE_BITS; code_bit++) begin
      for (int data_bit = 0; data_bit < UC_CHUNK_BITS; data_bit++) begin
        rows[code_bit][data_bit] = columns[data_bit][code_bit];
      end
    end
    return rows;
  endfunction

  localparam logic [UC_CODE_BITS-1:0][UC_CHUNK_BITS-1:0] CODE_ROWS = code_rows();

  // ===========================================================================
  // Code bits
  // ===========================================================================
  always_comb begin
    for (int code_bit = 0; code_bit < UC_CODE_BITS; code_bit++) begin
      o_code[code_bit] = ^(i_data & CODE_ROWS[code_bit]);
    end
  end

endmodule
