// =============================================================================
// nwl_tb_secded_pkg.sv : Reference SECDED code of the stored microcode word
// =============================================================================

package nwl_tb_secded_pkg;
  import nwl_pkg::*;

  localparam int CW_BITS = UC_CW_BITS;

  // Decoder outcome of one chunk
  typedef enum int {
    SECDED_CLEAN,
    SECDED_CORRECTED,
    SECDED_UNCORRECTABLE
  } secded_kind_e;

  // ===========================================================================
  // Columns
  // ===========================================================================
  // Built from the text of the Programming Reference: the weight-3 bytes by
  // bit triples and then sorted, the weight-5 bytes as listed there
  function automatic void columns(output logic [7:0] column[CW_BITS]);
    logic [7:0] weight3[$];
    logic [7:0] weight5[8] = '{8'h1F, 8'h2F, 8'h37, 8'h3B, 8'h3D, 8'h3E, 8'h4F, 8'h57};
    for (int a = 0; a < 8; a++) begin
      for (int b = a + 1; b < 8; b++) begin
        for (int c = b + 1; c < 8; c++) begin
          weight3.push_back(8'((1 << a) | (1 << b) | (1 << c)));
        end
      end
    end
    weight3.sort();
    for (int i = 0; i < 56; i++) begin
      column[i] = weight3[i];
    end
    for (int i = 0; i < 8; i++) begin
      column[56+i] = weight5[i];
      column[64+i] = 8'(1 << i);
    end
  endfunction

  // ===========================================================================
  // Encode and decode one chunk
  // ===========================================================================
  function automatic logic [7:0] encode(input logic [63:0] data);
    logic [7:0] column[CW_BITS];
    logic [7:0] code;
    columns(column);
    code = '0;
    for (int i = 0; i < 64; i++) begin
      if (data[i]) code = code ^ column[i];
    end
    return code;
  endfunction

  function automatic logic [CW_BITS-1:0] codeword(input logic [63:0] data);
    return {encode(data), data};
  endfunction

  // Corrected data, or the stored data bits when uncorrectable
  function automatic secded_kind_e decode(input logic [CW_BITS-1:0] stored,
                                          output logic [63:0] data);
    logic [7:0] column[CW_BITS];
    logic [7:0] syndrome;
    columns(column);
    data = stored[63:0];
    syndrome = stored[71:64] ^ encode(stored[63:0]);
    if (syndrome == '0) return SECDED_CLEAN;
    for (int i = 0; i < CW_BITS; i++) begin
      if (syndrome == column[i]) begin
        if (i < 64) data[i] = ~data[i];
        return SECDED_CORRECTED;
      end
    end
    return SECDED_UNCORRECTABLE;
  endfunction

  // ===========================================================================
  // Whole word, six chunks
  // ===========================================================================
  function automatic logic [UC_STORE_BITS-1:0] store_word(input logic [UC_BITS-1:0] word);
    logic [UC_STORE_BITS-1:0] stored;
    for (int chunk = 0; chunk < UC_CHUNKS; chunk++) begin
      stored[chunk*CW_BITS+:CW_BITS] = codeword(word[chunk*64+:64]);
    end
    return stored;
  endfunction

  // Word as a read returns it, with the lowest chunk of the reported kind
  function automatic secded_kind_e read_word(input logic [UC_STORE_BITS-1:0] stored,
                                             output logic [UC_BITS-1:0] word, output int chunk);
    secded_kind_e kind[UC_CHUNKS];
    logic [63:0] data;
    int first_corrected;
    int first_uncorrectable;
    first_corrected = -1;
    first_uncorrectable = -1;
    for (int c = 0; c < UC_CHUNKS; c++) begin
      kind[c] = decode(stored[c*CW_BITS+:CW_BITS], data);
      word[c*64+:64] = data;
      if (kind[c] == SECDED_CORRECTED && first_corrected < 0) first_corrected = c;
      if (kind[c] == SECDED_UNCORRECTABLE && first_uncorrectable < 0) first_uncorrectable = c;
    end
    chunk = 0;
    if (first_uncorrectable >= 0) begin
      for (int c = 0; c < UC_CHUNKS; c++) begin
        word[c*64+:64] = stored[c*CW_BITS+:64];
      end
      chunk = first_uncorrectable;
      return SECDED_UNCORRECTABLE;
    end
    if (first_corrected >= 0) begin
      chunk = first_corrected;
      return SECDED_CORRECTED;
    end
    return SECDED_CLEAN;
  endfunction

endpackage
