// =============================================================================
// nwl_alu.sv : Operator pipelines and result select
// =============================================================================

module nwl_alu
  import nwl_pkg::*;
(
    input  logic                                            i_clk,
    input  logic         [ FIELD_COUNT-1:0][FIELD_BITS-1:0] i_field,
    input  nwl_uc_pipe_t [  PIPE_COUNT-1:0]                 i_pipe,
    input  logic         [ CONST_COUNT-1:0][CONST_BITS-1:0] i_const,
    input  logic         [             2:0]                 i_sel_src,
    input  logic         [             2:0]                 i_size_src,
    input  logic         [ OFFSET_BITS-1:0]                 i_offset,
    input  logic         [WIN_LEN_BITS-1:0]                 i_win_len,
    input  logic         [   PORT_BITS-1:0]                 i_port,
    output logic         [  PIPE_COUNT-1:0][VALUE_BITS-1:0] o_result,
    output logic         [ SELECT_BITS-1:0]                 o_select,
    output logic         [  VALUE_BITS-1:0]                 o_size
);

  localparam int OPND_KINDS = 16;
  localparam int OP_KINDS = int'(OP_CTZ) + 1;
  localparam int RES_KINDS = int'(RES_ITE) + 1;
  localparam int HEAD_OPS = 2;
  localparam int SHIFT_BITS = $clog2(VALUE_BITS);
  localparam int COUNT_BITS = SHIFT_BITS + 1;

  typedef logic [VALUE_BITS-1:0] value_t;
  typedef logic [OP_KINDS-1:0] op_hot_t;
  typedef logic [RES_KINDS-1:0] res_hot_t;

  // ===========================================================================
  // Decode and operator functions
  // ===========================================================================

  // Codes 13 to 15 compute as PASS
  function automatic op_hot_t decode_op(input logic [3:0] code);
    op_hot_t hot;
    hot = '0;
    if (int'(code) < OP_KINDS) begin
      hot[code] = 1'b1;
    end else begin
      hot[OP_PASS] = 1'b1;
    end
    return hot;
  endfunction

  // Codes 5 to 7 select nothing and read zero
  function automatic res_hot_t decode_res(input logic [2:0] code);
    res_hot_t hot;
    hot = '0;
    if (int'(code) < RES_KINDS) begin
      hot[code] = 1'b1;
    end
    return hot;
  endfunction

  // Trailing zeros: the lowest set bit is isolated and its index encoded, and
  // an empty value counts 32. Each bit's OR of the bits below it is written
  // as its own reduction, so that it maps to a tree rather than a chain.
  function automatic logic [COUNT_BITS-1:0] count_trailing(input value_t value);
    value_t                  lowest;
    logic   [COUNT_BITS-1:0] count;
    for (int i = 0; i < VALUE_BITS; i++) begin
      lowest[i] = value[i] && ((value & ((value_t'(1) << i) - value_t'(1))) == '0);
    end
    count = '0;
    for (int i = 0; i < VALUE_BITS; i++) begin
      count = count | ({COUNT_BITS{lowest[i]}} & COUNT_BITS'(i));
    end
    count[SHIFT_BITS] = (value == '0);
    return count;
  endfunction

  function automatic value_t apply_op(input op_hot_t hot, input value_t x, input value_t y);
    value_t                either;
    value_t                sum;
    logic   [VALUE_BITS:0] diff;
    logic                  same;
    value_t                result;
    either = x | y;
    sum = x + y;
    diff = {1'b0, x} - {1'b0, y};
    same = (x == y);
    result = ({VALUE_BITS{hot[OP_PASS]}} & x)
           | ({VALUE_BITS{hot[OP_ADD]}} & sum)
           | ({VALUE_BITS{hot[OP_SUB]}} & diff[VALUE_BITS-1:0])
           | ({VALUE_BITS{hot[OP_AND]}} & (x & y))
           | ({VALUE_BITS{hot[OP_OR]}} & either)
           | ({VALUE_BITS{hot[OP_XOR]}} & (x ^ y))
           | ({VALUE_BITS{hot[OP_SHL]}} & (x << y[SHIFT_BITS-1:0]))
           | ({VALUE_BITS{hot[OP_SHR]}} & (x >> y[SHIFT_BITS-1:0]))
           | VALUE_BITS'(hot[OP_EQ] & same)
           | VALUE_BITS'(hot[OP_NE] & !same)
           | VALUE_BITS'(hot[OP_LT] & diff[VALUE_BITS])
           | VALUE_BITS'(hot[OP_GE] & !diff[VALUE_BITS])
           | ({VALUE_BITS{hot[OP_CTZ]}} & VALUE_BITS'(count_trailing(either)));
    return result;
  endfunction

  // ===========================================================================
  // Signals
  // ===========================================================================
  value_t   [OPND_KINDS-1:0]                                        source;
  logic     [PIPE_COUNT-1:0][       OPND_COUNT-1:0][OPND_KINDS-1:0] opnd_hot;

  value_t   [PIPE_COUNT-1:0][       OPND_COUNT-1:0]                 opnd_nxt;
  op_hot_t  [PIPE_COUNT-1:0][         OP_COUNT-1:0]                 op_hot_nxt;
  res_hot_t                                                         sel_hot_nxt;
  res_hot_t                                                         size_hot_nxt;

  // Cycle 6
  value_t   [PIPE_COUNT-1:0][       OPND_COUNT-1:0]                 opnd_r;
  op_hot_t  [PIPE_COUNT-1:0][         OP_COUNT-1:0]                 op_hot_r;
  res_hot_t                                                         sel_hot_c6_r;
  res_hot_t                                                         size_hot_c6_r;
  logic     [CONST_BITS-1:0]                                        sel_const_c6_r;
  logic     [CONST_BITS-1:0]                                        size_const_c6_r;
  value_t   [PIPE_COUNT-1:0]                                        head;
  value_t   [PIPE_COUNT-1:0]                                        partial_nxt;

  // Cycle 7
  value_t   [PIPE_COUNT-1:0]                                        partial_r;
  value_t   [PIPE_COUNT-1:0][OP_COUNT-HEAD_OPS-1:0]                 tail_opnd_r;
  op_hot_t  [PIPE_COUNT-1:0][OP_COUNT-HEAD_OPS-1:0]                 tail_op_hot_r;
  res_hot_t                                                         sel_hot_c7_r;
  res_hot_t                                                         size_hot_c7_r;
  logic     [CONST_BITS-1:0]                                        sel_const_c7_r;
  logic     [CONST_BITS-1:0]                                        size_const_c7_r;
  value_t   [PIPE_COUNT-1:0]                                        tail;
  value_t   [PIPE_COUNT-1:0]                                        result_nxt;

  // Cycle 8
  value_t   [PIPE_COUNT-1:0]                                        result_r;
  res_hot_t                                                         sel_hot_c8_r;
  res_hot_t                                                         size_hot_c8_r;
  logic     [CONST_BITS-1:0]                                        sel_const_c8_r;
  logic     [CONST_BITS-1:0]                                        size_const_c8_r;
  logic                                                             p0_set;
  logic     [PIPE_COUNT-1:0]                                        sel_pick;
  logic     [PIPE_COUNT-1:0]                                        size_pick;

  // ===========================================================================
  // Cycle 5, operand select
  // ===========================================================================
  always_comb begin
    for (int k = 0; k < FIELD_COUNT; k++) begin
      source[k] = i_field[k];
    end
    source[OPND_C0]     = VALUE_BITS'(i_const[0]);
    source[OPND_C1]     = VALUE_BITS'(i_const[1]);
    source[OPND_C2]     = VALUE_BITS'(i_const[2]);
    source[OPND_C01]    = {i_const[1], i_const[0]};
    source[OPND_ZERO]   = '0;
    source[OPND_OFFSET] = VALUE_BITS'(i_offset);
    source[OPND_WINLEN] = VALUE_BITS'(i_win_len);
    source[OPND_PORT]   = VALUE_BITS'(i_port);
  end

  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int i = 0; i < OPND_COUNT; i++) begin
        opnd_hot[p][i] = OPND_KINDS'(1'b1) << i_pipe[p].opnd[i];
        opnd_nxt[p][i] = '0;
        for (int s = 0; s < OPND_KINDS; s++) begin
          opnd_nxt[p][i] = opnd_nxt[p][i] | ({VALUE_BITS{opnd_hot[p][i][s]}} & source[s]);
        end
      end
    end
  end

  // Opcode and result source decode
  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int i = 0; i < OP_COUNT; i++) begin
        op_hot_nxt[p][i] = decode_op(i_pipe[p].op[i]);
      end
    end
    sel_hot_nxt  = decode_res(i_sel_src);
    size_hot_nxt = decode_res(i_size_src);
  end

  always_ff @(posedge i_clk) begin
    opnd_r          <= opnd_nxt;
    op_hot_r        <= op_hot_nxt;
    sel_hot_c6_r    <= sel_hot_nxt;
    size_hot_c6_r   <= size_hot_nxt;
    sel_const_c6_r  <= i_const[0];
    size_const_c6_r <= i_const[1];
  end

  // ===========================================================================
  // Cycle 6, op1 and op2
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      head[p]        = apply_op(op_hot_r[p][0], opnd_r[p][0], opnd_r[p][1]);
      partial_nxt[p] = apply_op(op_hot_r[p][1], head[p], opnd_r[p][2]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      partial_r[p] <= partial_nxt[p];
      for (int i = 0; i < OP_COUNT - HEAD_OPS; i++) begin
        tail_opnd_r[p][i]   <= opnd_r[p][HEAD_OPS+1+i];
        tail_op_hot_r[p][i] <= op_hot_r[p][HEAD_OPS+i];
      end
    end
    sel_hot_c7_r    <= sel_hot_c6_r;
    size_hot_c7_r   <= size_hot_c6_r;
    sel_const_c7_r  <= sel_const_c6_r;
    size_const_c7_r <= size_const_c6_r;
  end

  // ===========================================================================
  // Cycle 7, op3 and op4
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      tail[p]       = apply_op(tail_op_hot_r[p][0], partial_r[p], tail_opnd_r[p][0]);
      result_nxt[p] = apply_op(tail_op_hot_r[p][1], tail[p], tail_opnd_r[p][1]);
    end
  end

  always_ff @(posedge i_clk) begin
    result_r        <= result_nxt;
    sel_hot_c8_r    <= sel_hot_c7_r;
    size_hot_c8_r   <= size_hot_c7_r;
    sel_const_c8_r  <= sel_const_c7_r;
    size_const_c8_r <= size_const_c7_r;
  end

  // ===========================================================================
  // Cycle 8, result select
  // ===========================================================================
  assign p0_set = |result_r[0];

  // ITE folds into the P1 and P2 picks
  always_comb begin
    sel_pick[0]  = sel_hot_c8_r[RES_P0];
    sel_pick[1]  = sel_hot_c8_r[RES_P1] | (sel_hot_c8_r[RES_ITE] & p0_set);
    sel_pick[2]  = sel_hot_c8_r[RES_P2] | (sel_hot_c8_r[RES_ITE] & !p0_set);
    size_pick[0] = size_hot_c8_r[RES_P0];
    size_pick[1] = size_hot_c8_r[RES_P1] | (size_hot_c8_r[RES_ITE] & p0_set);
    size_pick[2] = size_hot_c8_r[RES_P2] | (size_hot_c8_r[RES_ITE] & !p0_set);
  end

  always_comb begin
    o_select = {SELECT_BITS{sel_hot_c8_r[RES_CONST]}} & SELECT_BITS'(sel_const_c8_r);
    o_size   = {VALUE_BITS{size_hot_c8_r[RES_CONST]}} & VALUE_BITS'(size_const_c8_r);
    for (int p = 0; p < PIPE_COUNT; p++) begin
      o_select = o_select | ({SELECT_BITS{sel_pick[p]}} & result_r[p]);
      o_size   = o_size | ({VALUE_BITS{size_pick[p]}} & result_r[p]);
    end
  end

  assign o_result = result_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_pipe_check
    for (genvar i = 0; i < OPND_COUNT; i++) begin : g_opnd_check
      a_opnd_onehot :
      assert property (@(posedge i_clk) $onehot(opnd_hot[p][i]));
    end
    for (genvar i = 0; i < OP_COUNT; i++) begin : g_op_check
      a_op_onehot :
      assert property (@(posedge i_clk) $onehot(op_hot_nxt[p][i]));
    end
  end

  a_sel_onehot0 :
  assert property (@(posedge i_clk) $onehot0(sel_hot_nxt));
  a_size_onehot0 :
  assert property (@(posedge i_clk) $onehot0(size_hot_nxt));

  // Illegal result codes decode to nothing
  a_sel_illegal :
  assert property (@(posedge i_clk) (int'(i_sel_src) >= RES_KINDS) |-> (sel_hot_nxt == '0));
  a_size_illegal :
  assert property (@(posedge i_clk) (int'(i_size_src) >= RES_KINDS) |-> (size_hot_nxt == '0));
`endif

endmodule
