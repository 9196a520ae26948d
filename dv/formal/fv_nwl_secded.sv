// =============================================================================
// fv_nwl_secded.sv : Formal harness for single and double errors of a chunk
// =============================================================================

module fv_nwl_secded
  import nwl_pkg::*;
(
    input logic [UC_CHUNK_BITS-1:0] i_data,
    input logic [              6:0] i_first,
    input logic [              6:0] i_second
);

  // ===========================================================================
  // Clean, single and double error codewords
  // ===========================================================================
  logic [UC_CODE_BITS-1:0] code;
  logic [  UC_CW_BITS-1:0] clean;
  logic [  UC_CW_BITS-1:0] single;
  logic [  UC_CW_BITS-1:0] double;
  logic                    first_in_range;
  logic                    second_in_range;

  nwl_secded_enc u_enc (
      .i_data(i_data),
      .o_code(code)
  );

  assign clean           = {code, i_data};
  assign first_in_range  = int'(i_first) < UC_CW_BITS;
  assign second_in_range = (int'(i_second) < UC_CW_BITS) && (i_second != i_first);
  assign single          = clean ^ (UC_CW_BITS'(first_in_range) << i_first);
  assign double          = single ^ (UC_CW_BITS'(second_in_range) << i_second);

  // ===========================================================================
  // Decoders
  // ===========================================================================
  logic [UC_CHUNK_BITS-1:0] clean_data;
  logic                     clean_corrected;
  logic                     clean_uncorrectable;
  logic [UC_CHUNK_BITS-1:0] single_data;
  logic                     single_corrected;
  logic                     single_uncorrectable;
  logic [UC_CHUNK_BITS-1:0] double_data;
  logic                     double_corrected;
  logic                     double_uncorrectable;

  nwl_secded_dec u_dec_clean (
      .i_data         (clean[UC_CHUNK_BITS-1:0]),
      .i_code         (clean[UC_CW_BITS-1:UC_CHUNK_BITS]),
      .o_data         (clean_data),
      .o_corrected    (clean_corrected),
      .o_uncorrectable(clean_uncorrectable)
  );

  nwl_secded_dec u_dec_single (
      .i_data         (single[UC_CHUNK_BITS-1:0]),
      .i_code         (single[UC_CW_BITS-1:UC_CHUNK_BITS]),
      .o_data         (single_data),
      .o_corrected    (single_corrected),
      .o_uncorrectable(single_uncorrectable)
  );

  nwl_secded_dec u_dec_double (
      .i_data         (double[UC_CHUNK_BITS-1:0]),
      .i_code         (double[UC_CW_BITS-1:UC_CHUNK_BITS]),
      .o_data         (double_data),
      .o_corrected    (double_corrected),
      .o_uncorrectable(double_uncorrectable)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Positions 72 to 127 stand for no error, so the clean word is covered too
  always_comb begin
    f_clean : assert (clean_data == i_data && !clean_corrected && !clean_uncorrectable);

    if (first_in_range) begin
      f_single_data : assert (single_data == i_data);
      f_single_flags : assert (single_corrected && !single_uncorrectable);
    end

    if (first_in_range && second_in_range) begin
      f_double_flags : assert (double_uncorrectable && !double_corrected);
      f_double_data : assert (double_data == double[UC_CHUNK_BITS-1:0]);
    end

    c_single_code : cover (first_in_range && i_first >= 7'(UC_CHUNK_BITS) && single_corrected);
    c_double_mixed :
    cover (first_in_range && second_in_range && i_first < 7'(UC_CHUNK_BITS)
                            && i_second >= 7'(UC_CHUNK_BITS) && double_uncorrectable);
  end

endmodule
