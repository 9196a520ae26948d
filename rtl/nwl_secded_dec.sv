// =============================================================================
// nwl_secded_dec.sv : Hsiao (72,64) check and correction of one chunk
// =============================================================================

module nwl_secded_dec
  import nwl_pkg::*;
(
    input  logic [UC_CHUNK_BITS-1:0] i_data,
    input  logic [ UC_CODE_BITS-1:0] i_code,
    output logic [UC_CHUNK_BITS-1:0] o_data,
    output logic                     o_corrected,
    output logic                     o_uncorrectable
);

  // ===========================================================================
  // Data columns
  // ===========================================================================
  // The code bit columns are the unit vectors, so they need no table
  localparam logic [UC_CHUNK_BITS-1:0][UC_CODE_BITS-1:0] DATA_COLUMNS = secded_columns();

  // ===========================================================================
  // Syndrome
  // ===========================================================================
  logic [UC_CODE_BITS-1:0] data_code;
  logic [UC_CODE_BITS-1:0] syndrome;

  nwl_secded_enc u_enc (
      .i_data(i_data),
      .o_code(data_code)
  );

  assign syndrome = i_code ^ data_code;

  // ===========================================================================
  // Correction
  // ===========================================================================
  logic [UC_CHUNK_BITS-1:0] data_flip;
  logic                     code_flip;

  always_comb begin
    for (int data_bit = 0; data_bit < UC_CHUNK_BITS; data_bit++) begin
      data_flip[data_bit] = syndrome == DATA_COLUMNS[data_bit];
    end
  end

  assign code_flip       = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign o_data          = i_data ^ data_flip;
  assign o_corrected     = (data_flip != '0) || code_flip;
  assign o_uncorrectable = (syndrome != '0) && !o_corrected;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The 72 columns are distinct, so a syndrome names one bit at most
  always_comb begin
    a_one_flip : assert ($onehot0({data_flip, code_flip}));
  end
`endif

endmodule
