// =============================================================================
// tb_nwl_secded.sv : Unit testbench for the SECDED chunk encoder and decoder
// =============================================================================

module tb_nwl_secded;
  import nwl_pkg::*;
  import nwl_tb_unit_pkg::*;
  import nwl_tb_secded_pkg::*;

  localparam int RANDOM_WORDS = 40;
  localparam int ERROR_LIMIT = 20;
  localparam int PAIRS = CW_BITS * (CW_BITS - 1) / 2;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic [UC_CHUNK_BITS-1:0] enc_data;
  logic [ UC_CODE_BITS-1:0] enc_code;
  logic [      CW_BITS-1:0] dec_stored;
  logic [UC_CHUNK_BITS-1:0] dec_data;
  logic                     dec_corrected;
  logic                     dec_uncorrectable;

  nwl_secded_enc u_enc (
      .i_data(enc_data),
      .o_code(enc_code)
  );

  nwl_secded_dec u_dec (
      .i_data         (dec_stored[UC_CHUNK_BITS-1:0]),
      .i_code         (dec_stored[CW_BITS-1:UC_CHUNK_BITS]),
      .o_data         (dec_data),
      .o_corrected    (dec_corrected),
      .o_uncorrectable(dec_uncorrectable)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int errors;
  int singles;
  int doubles;
  int syndromes;
  int words;

  function automatic void fail(input string msg);
    count_error(errors, ERROR_LIMIT, $sformatf("ERROR: %s", msg));
  endfunction

  // One stored chunk through the decoder, against the reference outcome
  task automatic decode_one(input logic [CW_BITS-1:0] stored, input secded_kind_e want_kind,
                            input logic [63:0] want_data, input string what);
    dec_stored = stored;
    #1;
    if (dec_corrected !== (want_kind == SECDED_CORRECTED)
        || dec_uncorrectable !== (want_kind == SECDED_UNCORRECTABLE)) begin
      fail($sformatf(
           "%s: corrected %0b uncorrectable %0b, expected %s",
           what,
           dec_corrected,
           dec_uncorrectable,
           want_kind.name()
           ));
    end
    if (dec_data !== want_data) begin
      fail($sformatf("%s: data %016x, expected %016x", what, dec_data, want_data));
    end
  endtask

  // ===========================================================================
  // Every error of one data word
  // ===========================================================================
  task automatic word_errors(input logic [63:0] data);
    logic         [CW_BITS-1:0] clean;
    logic         [       63:0] ref_data;
    secded_kind_e               ref_kind;
    clean = codeword(data);
    words++;

    enc_data = data;
    #1;
    if (enc_code !== clean[71:64]) begin
      fail($sformatf("code of %016x is %02x, expected %02x", data, enc_code, clean[71:64]));
    end
    decode_one(clean, SECDED_CLEAN, data, $sformatf("clean %016x", data));

    // Single errors are corrected, whether in a data or a code bit
    for (int a = 0; a < CW_BITS; a++) begin
      logic [CW_BITS-1:0] stored;
      stored = clean;
      stored[a] = ~stored[a];
      ref_kind = decode(stored, ref_data);
      if (ref_kind != SECDED_CORRECTED || ref_data != data) begin
        fail($sformatf("reference leaves bit %0d of %016x", a, data));
      end
      decode_one(stored, SECDED_CORRECTED, data, $sformatf("bit %0d of %016x", a, data));
      singles++;
    end

    // Double errors are flagged and the stored data bits pass unchanged
    for (int a = 0; a < CW_BITS; a++) begin
      for (int b = a + 1; b < CW_BITS; b++) begin
        logic [CW_BITS-1:0] stored;
        stored = clean;
        stored[a] = ~stored[a];
        stored[b] = ~stored[b];
        ref_kind = decode(stored, ref_data);
        if (ref_kind != SECDED_UNCORRECTABLE) begin
          fail($sformatf("reference misses bits %0d and %0d of %016x", a, b, data));
        end
        decode_one(stored, SECDED_UNCORRECTABLE, stored[63:0], $sformatf(
                   "bits %0d and %0d of %016x", a, b, data));
        doubles++;
      end
    end

    // All 256 syndromes on the clean data: a column is a single error, any
    // other nonzero syndrome is uncorrectable, odd or even
    for (int syndrome = 0; syndrome < 256; syndrome++) begin
      logic [CW_BITS-1:0] stored;
      stored = clean;
      stored[71:64] = stored[71:64] ^ 8'(syndrome);
      ref_kind = decode(stored, ref_data);
      decode_one(stored, ref_kind, ref_data, $sformatf("syndrome %02x of %016x", syndrome, data));
      syndromes++;
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int         seed;
    logic [7:0] column[CW_BITS];
    seed = plusarg_seed();
    void'($urandom(seed));
    errors = 0;
    singles = 0;
    doubles = 0;
    syndromes = 0;
    words = 0;

    // Columns named in the Programming Reference
    columns(column);
    if (column[0] != 8'h07 || column[1] != 8'h0B || column[2] != 8'h0D || column[3] != 8'h0E
        || column[4] != 8'h13 || column[55] != 8'hE0 || column[56] != 8'h1F
        || column[63] != 8'h57 || column[64] != 8'h01 || column[71] != 8'h80) begin
      fail("reference columns differ from the Programming Reference");
    end

    word_errors('0);
    word_errors('1);
    for (int i = 0; i < 64; i += 9) begin
      word_errors(64'(1) << i);
    end
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      word_errors({$urandom(), $urandom()});
    end

    if (doubles != words * PAIRS || singles != words * CW_BITS) begin
      fail($sformatf("%0d singles and %0d doubles for %0d words", singles, doubles, words));
    end
    $display("seed %0d: %0d words, %0d single, %0d double errors, %0d syndromes", seed, words,
             singles, doubles, syndromes);
    verdict(errors, "tb_nwl_secded");
  end

endmodule
