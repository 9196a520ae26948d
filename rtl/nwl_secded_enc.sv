// =============================================================================
// nwl_secded_enc.sv : Hsiao (72,64) code bits of one chunk
// =============================================================================

module nwl_secded_enc
  import nwl_pkg::*;
(
    input  logic [UC_CHUNK_BITS-1:0] i_data,
    output logic [ UC_CODE_BITS-1:0] o_code
);

  localparam int WEIGHT3_COLUMNS = 56;

  // ===========================================================================
  // Parity matrix
  // ===========================================================================
  // Data bits 0 to 55 take the weight-3 columns in increasing order, data
  // bits 56 to 63 the first eight weight-5 columns
  function automatic logic [UC_CODE_BITS-1:0] data_column(input int data_bit);
    logic [UC_CODE_BITS-1:0] column;
    int                      weight;
    int                      rank;
    column = '0;
    weight = (data_bit < WEIGHT3_COLUMNS) ? 3 : 5;
    rank   = (data_bit < WEIGHT3_COLUMNS) ? data_bit : data_bit - WEIGHT3_COLUMNS;
    for (int value = 0; value < (1 << UC_CODE_BITS); value++) begin
      if ($countones(UC_CODE_BITS'(value)) == weight) begin
        if (rank == 0) begin
          column = UC_CODE_BITS'(value);
        end
        rank--;
      end
    end
    return column;
  endfunction

  function automatic logic [UC_CODE_BITS-1:0][UC_CHUNK_BITS-1:0] code_rows();
    logic [UC_CODE_BITS-1:0][UC_CHUNK_BITS-1:0] rows;
    logic [UC_CODE_BITS-1:0]                    column;
    rows = '0;
    for (int data_bit = 0; data_bit < UC_CHUNK_BITS; data_bit++) begin
      column = data_column(data_bit);
      for (int code_bit = 0; code_bit < UC_CODE_BITS; code_bit++) begin
        rows[code_bit][data_bit] = column[code_bit];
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
