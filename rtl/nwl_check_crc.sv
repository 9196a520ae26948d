// =============================================================================
// nwl_check_crc.sv : CRC-32 of one 384-bit record per cycle
// =============================================================================

module nwl_check_crc
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_init,
    input logic                     i_valid,
    input logic [TBL_DATA_BITS-1:0] i_data,

    output logic [CRC_BITS-1:0] o_crc
);

  localparam logic [CRC_BITS-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_BITS-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [CRC_BITS-1:0] CRC_XOR_OUT = 32'hFFFF_FFFF;

  typedef logic [CRC_BITS-1:0][TBL_DATA_BITS-1:0] data_matrix_t;
  typedef logic [CRC_BITS-1:0][CRC_BITS-1:0] state_matrix_t;

  // ===========================================================================
  // Record matrices
  // ===========================================================================
  // One bit of the reflected CRC, with a zero input bit
  function automatic logic [CRC_BITS-1:0] crc_bit(input logic [CRC_BITS-1:0] state);
    return (state >> 1) ^ (state[0] ? CRC_POLY : '0);
  endfunction

  // Row i holds the record bits that feed state bit i. Record bit k enters
  // at state bit 0 and then takes the TBL_DATA_BITS - k bits that remain.
  function automatic data_matrix_t data_rows();
    data_matrix_t                rows;
    logic         [CRC_BITS-1:0] column;
    column = CRC_BITS'(1);
    for (int source = TBL_DATA_BITS - 1; source >= 0; source--) begin
      column = crc_bit(column);
      for (int target = 0; target < CRC_BITS; target++) begin
        rows[target][source] = column[target];
      end
    end
    return rows;
  endfunction

  // State bit k takes k bits to reach bit 0 unchanged, where record bit k
  // enters, and then the same TBL_DATA_BITS - k bits. The state rows are
  // therefore the low columns of the record rows.
  function automatic state_matrix_t state_rows(input data_matrix_t data);
    state_matrix_t rows;
    for (int target = 0; target < CRC_BITS; target++) begin
      rows[target] = data[target][CRC_BITS-1:0];
    end
    return rows;
  endfunction

  localparam data_matrix_t DATA_ROWS = data_rows();
  localparam state_matrix_t STATE_ROWS = state_rows(DATA_ROWS);

  // ===========================================================================
  // Data term
  // ===========================================================================
  logic [CRC_BITS-1:0] data_term;
  logic [CRC_BITS-1:0] data_term_r;
  logic                data_valid_r;

  always_comb begin
    for (int target = 0; target < CRC_BITS; target++) begin
      data_term[target] = ^(i_data & DATA_ROWS[target]);
    end
  end

  always_ff @(posedge i_clk) begin
    data_term_r <= data_term;
  end

  // ===========================================================================
  // State
  // ===========================================================================
  logic [CRC_BITS-1:0] state_r;
  logic [CRC_BITS-1:0] state_nxt;
  logic [CRC_BITS-1:0] state_fold;

  always_comb begin
    for (int target = 0; target < CRC_BITS; target++) begin
      state_fold[target] = ^(state_r & STATE_ROWS[target]);
    end
    if (i_init) begin
      state_nxt = CRC_INIT;
    end else if (data_valid_r) begin
      state_nxt = state_fold ^ data_term_r;
    end else begin
      state_nxt = state_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
      state_r      <= CRC_INIT;
    end else begin
      data_valid_r <= i_valid && !i_init;
      state_r      <= state_nxt;
    end
  end

  assign o_crc = state_r ^ CRC_XOR_OUT;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // zlib crc32 of the 48 bytes 0x01 to 0x30, taken as one record
  localparam logic [CRC_BITS-1:0] SAMPLE_CRC = 32'h73C1_0DCA;

  function automatic logic [CRC_BITS-1:0] sample_crc();
    logic [TBL_DATA_BITS-1:0] record;
    logic [     CRC_BITS-1:0] state;
    for (int byte_index = 0; byte_index < TBL_DATA_BITS / 8; byte_index++) begin
      record[8*byte_index+:8] = 8'(byte_index + 1);
    end
    state = CRC_INIT;
    for (int target = 0; target < CRC_BITS; target++) begin
      state[target] = ^(CRC_INIT & STATE_ROWS[target]) ^ ^(record & DATA_ROWS[target]);
    end
    return state ^ CRC_XOR_OUT;
  endfunction

  if (sample_crc() != SAMPLE_CRC) begin : g_matrix_check
    $error("CRC matrices disagree with the sample record");
  end

  a_init_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> !data_valid_r);
`endif

endmodule
