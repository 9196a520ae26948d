// =============================================================================
// nwl_check.sv : Shadow bank CRC and consistency check
// =============================================================================

module nwl_check
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                             i_start,
    input logic                                             i_bank,
    input nwl_port_entry_t [BANK_COUNT-1:0][PORT_COUNT-1:0] i_port_table,
    input logic            [BANK_COUNT-1:0]                 i_bank_in_use,

    output nwl_tbl_req_t                     o_tbl_req,
    input  logic         [TBL_DATA_BITS-1:0] i_tbl_rdata,
    input  nwl_ecc_evt_t                     i_tbl_ecc,

    output logic           o_busy,
    output logic           o_finish,
    output nwl_check_res_t o_finish_result,
    output logic           o_done,
    output nwl_check_res_t o_result
);

  localparam int COUNT_BITS = $clog2(CHECK_CYCLES);
  localparam logic [COUNT_BITS-1:0] LAST_COUNT = COUNT_BITS'(CHECK_CYCLES - 1);
  localparam logic [TC_INDEX_BITS-1:0] LAST_PORT = TC_INDEX_BITS'(PORT_COUNT - 1);
  localparam logic [TC_INDEX_BITS-1:0] LAST_WORD = TC_INDEX_BITS'(UC_DEPTH - 1);
  localparam logic [TC_INDEX_BITS-1:0] LAST_ENTRY = TC_INDEX_BITS'(TC_ENTRIES - 1);
  localparam logic [STEP_BITS-1:0] LAST_STEP = STEP_BITS'(STEP_COUNT - 1);

  localparam int TC_ENTRY_BITS = $bits(nwl_tc_entry_t);
  localparam int PORT_ENTRY_BITS = $bits(nwl_port_entry_t);
  localparam int SRC_SUM_BITS = KW_SRC_BITS + 1;
  localparam int KEY_SUM_BITS = KEY_OFF_BITS + 1;
  localparam int BIT_SUM_BITS = BIT_OFF_BITS + 1;
  localparam int STRIDE_SHIFT_BITS = 3;
  localparam int STRIDE_SHIFT_MAX = 6;
  localparam int GATHER_SUM_BITS = WIDTH_BITS + STRIDE_SHIFT_MAX + 1;
  localparam logic [STRIDE_SHIFT_BITS-1:0] STRIDE_SHIFT_BASE = 3'd3;
  localparam logic [KW_SRC_BITS-1:0] LAST_VALUE_SRC = KW_SRC_BITS'(KV_C01);
  localparam logic [1:0] ACT_ILLEGAL = 2'd3;

  // Cycles from the start to the last entry leaving the rule and CRC stages
  localparam int ISSUE_FIRST = 1;
  localparam int RESULT_STAGES = 3;
  localparam int RESULT_READY = ISSUE_FIRST + CHECK_ENTRIES - 1 + TBL_RD_LATENCY + RESULT_STAGES;

  typedef struct packed {
    logic                     valid;
    logic [1:0]               table_id;
    logic [STEP_BITS-1:0]     step;
    logic [TC_INDEX_BITS-1:0] index;
  } entry_tag_t;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  logic                  busy_r;
  logic                  busy_nxt;
  logic [COUNT_BITS-1:0] count_r;
  logic                  finish;
  logic                  bank_r;

  assign finish   = busy_r && (count_r == LAST_COUNT);
  assign busy_nxt = i_start || (busy_r && !finish);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      count_r <= '0;
      bank_r  <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      if (i_start) begin
        count_r <= COUNT_BITS'(1);
        bank_r  <= i_bank;
      end else if (busy_r) begin
        count_r <= count_r + COUNT_BITS'(1);
      end
    end
  end

  // ===========================================================================
  // Entry issue, in image order
  // ===========================================================================
  entry_tag_t issue_r;
  entry_tag_t issue_nxt;

  always_comb begin
    issue_nxt = issue_r;
    if (i_start) begin
      issue_nxt          = '0;
      issue_nxt.valid    = 1'b1;
      issue_nxt.table_id = TBL_PORT;
    end else if (issue_r.valid) begin
      issue_nxt.index = issue_r.index + TC_INDEX_BITS'(1);
      case (issue_r.table_id)
        TBL_PORT: begin
          if (issue_r.index == LAST_PORT) begin
            issue_nxt.table_id = TBL_UCODE;
            issue_nxt.index    = '0;
          end
        end
        TBL_UCODE: begin
          if (issue_r.index == LAST_WORD) begin
            issue_nxt.table_id = TBL_TCAM;
            issue_nxt.index    = '0;
          end
        end
        default: begin
          if (issue_r.index == LAST_ENTRY) begin
            issue_nxt.table_id = TBL_UCODE;
            issue_nxt.index    = '0;
            issue_nxt.step     = issue_r.step + STEP_BITS'(1);
            issue_nxt.valid    = (issue_r.step != LAST_STEP);
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= '0;
    end else begin
      issue_r <= issue_nxt;
    end
  end

  // Port entries come from the register copy and need no request. The
  // request fields are zero while no request is made, so that nwl_cfg can
  // merge them with its own.
  logic req_valid;

  assign req_valid = issue_r.valid && (issue_r.table_id != TBL_PORT);

  always_comb begin
    o_tbl_req = '0;
    if (req_valid) begin
      o_tbl_req.valid    = 1'b1;
      o_tbl_req.table_id = issue_r.table_id;
      o_tbl_req.bank     = bank_r;
      o_tbl_req.step     = issue_r.step;
      o_tbl_req.index    = issue_r.index;
    end
  end

  // ===========================================================================
  // Read return
  // ===========================================================================
  localparam logic [TBL_DATA_BITS-1:0] TC_KEEP = {
    {(TBL_DATA_BITS - TC_ENTRY_BITS) {1'b0}}, {TC_ENTRY_BITS{1'b1}}
  };

  entry_tag_t      [TBL_RD_LATENCY-1:0] tag_r;
  entry_tag_t                           arrive_tag;
  logic            [ TBL_DATA_BITS-1:0] arrive_data;
  logic                                 arrive_uncorrectable;
  nwl_port_entry_t                      arrive_port;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r[0] <= issue_r;
      for (int stage = 1; stage < TBL_RD_LATENCY; stage++) begin
        tag_r[stage] <= tag_r[stage-1];
      end
    end
  end

  assign arrive_tag  = tag_r[TBL_RD_LATENCY-1];
  assign arrive_port = i_port_table[bank_r][arrive_tag.index[PORT_BITS-1:0]];

  // A microcode word arrives corrected, or as stored when uncorrectable
  always_comb begin
    case (arrive_tag.table_id)
      TBL_PORT: arrive_data = TBL_DATA_BITS'(arrive_port);
      TBL_TCAM: arrive_data = i_tbl_rdata & TC_KEEP;
      default:  arrive_data = i_tbl_rdata;
    endcase
  end

  assign arrive_uncorrectable = (arrive_tag.table_id == TBL_UCODE) && i_tbl_ecc.uncorrectable;

  // The check needs only the flag, the error log takes the rest
  logic unused_ecc_bits;
  assign unused_ecc_bits = ^{i_tbl_ecc.corrected, i_tbl_ecc.chunk, i_tbl_ecc.bank, i_tbl_ecc.index};

  entry_tag_t                     entry_tag_r;
  logic       [TBL_DATA_BITS-1:0] entry_data_r;
  logic                           entry_uncorrectable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_tag_r <= '0;
    end else begin
      entry_tag_r <= arrive_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive_tag.valid) begin
      entry_data_r          <= arrive_data;
      entry_uncorrectable_r <= arrive_uncorrectable;
    end
  end

  // ===========================================================================
  // Entry decode
  // ===========================================================================
  nwl_uc_word_t    word;
  nwl_tc_entry_t   tc_entry;
  nwl_port_entry_t port;
  logic            is_port;
  logic            is_word;
  logic            is_tc_entry;

  assign word    = nwl_uc_word_t'(entry_data_r[UC_BITS-1:0]);
  assign tc_entry    = nwl_tc_entry_t'(entry_data_r[TC_ENTRY_BITS-1:0]);
  assign port    = nwl_port_entry_t'(entry_data_r[PORT_ENTRY_BITS-1:0]);
  assign is_port = entry_tag_r.valid && (entry_tag_r.table_id == TBL_PORT);
  assign is_word = entry_tag_r.valid && (entry_tag_r.table_id == TBL_UCODE);
  assign is_tc_entry = entry_tag_r.valid && (entry_tag_r.table_id == TBL_TCAM);

  // Only the CRC reads the constants and the start offset
  logic unused_entry_bits;
  assign unused_entry_bits = ^{word.consts, port.start_offset};

  // ===========================================================================
  // Reachability
  // ===========================================================================
  logic [UC_DEPTH-1:0]                reach_r;
  logic [UC_DEPTH-1:0]                reach_nxt;
  logic [UC_DEPTH-1:0]                reach_next_r;
  logic [UC_DEPTH-1:0]                reach_next_nxt;
  logic [UC_DEPTH-1:0]                live_r;
  logic [UC_DEPTH-1:0][TYPE_BITS-1:0] type_r;
  logic                               word_reached;
  logic                               type_hit;
  logic                               tc_entry_adds;

  assign word_reached = reach_r[entry_tag_r.index[UC_INDEX_BITS-1:0]];

  // The type part of the entry against the live words of its step
  always_comb begin
    type_hit = 1'b0;
    for (int index = 0; index < UC_DEPTH; index++) begin
      type_hit = type_hit || (live_r[index]
          && (((type_r[index] ^ tc_entry.value[SELECT_BITS+:TYPE_BITS])
          & tc_entry.mask[SELECT_BITS+:TYPE_BITS]) == '0));
    end
  end

  // A CONTINUE at the last step leads to DEPTH and reaches nothing
  assign tc_entry_adds = is_tc_entry && tc_entry.valid && (tc_entry.action == ACT_CONTINUE) && type_hit
      && (entry_tag_r.step != LAST_STEP);

  always_comb begin
    reach_nxt      = reach_r;
    reach_next_nxt = reach_next_r;
    if (i_start) begin
      reach_nxt      = '0;
      reach_next_nxt = '0;
    end else begin
      if (is_port && port.valid) begin
        reach_nxt[port.start_index] = 1'b1;
      end
      if (tc_entry_adds) begin
        reach_next_nxt[tc_entry.next_index] = 1'b1;
      end
      if (is_tc_entry && (entry_tag_r.index == LAST_ENTRY)) begin
        reach_nxt      = reach_next_nxt;
        reach_next_nxt = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reach_r      <= '0;
      reach_next_r <= '0;
    end else begin
      reach_r      <= reach_nxt;
      reach_next_r <= reach_next_nxt;
    end
  end

  // Every word of a step is seen before its tc_entry entries. A word with
  // an uncorrectable error counts as not valid.
  always_ff @(posedge i_clk) begin
    if (is_word) begin
      live_r[entry_tag_r.index[UC_INDEX_BITS-1:0]] <= word.ctrl.valid && word_reached
          && !entry_uncorrectable_r;
      type_r[entry_tag_r.index[UC_INDEX_BITS-1:0]] <= word.ctrl.hdr_type;
    end
  end

  // ===========================================================================
  // Rules
  // ===========================================================================
  logic      fail_extract;
  logic      fail_copy;
  logic      fail_key;
  logic      fail_opcode;
  logic      fail_source;
  logic      fail_stride;
  nwl_rule_e word_rule;
  nwl_rule_e entry_rule;

  always_comb begin
    fail_extract = 1'b0;
    for (int field = 0; field < FIELD_COUNT; field++) begin
      logic [BIT_SUM_BITS-1:0] last_bit;
      last_bit = BIT_SUM_BITS'(word.ext[field].bit_off) + BIT_SUM_BITS'(word.ext[field].width_m1);
      fail_extract = fail_extract || (word.ext[field].en && last_bit[BIT_SUM_BITS-1]);
    end
  end

  always_comb begin
    fail_copy   = 1'b0;
    fail_key    = 1'b0;
    fail_source = 1'b0;
    for (int write = 0; write < KW_COUNT; write++) begin
      logic [ SRC_SUM_BITS-1:0] last_source;
      logic [ KEY_SUM_BITS-1:0] last_key;
      logic [KW_COUNT_BITS-1:0] count_m1;
      count_m1 = word.kw[write].copy ? word.kw[write].count_m1
                                     : KW_COUNT_BITS'(word.kw[write].count_m1[1:0]);
      last_source = SRC_SUM_BITS'(word.kw[write].src) + SRC_SUM_BITS'(word.kw[write].count_m1);
      last_key = KEY_SUM_BITS'(word.kw[write].key_off) + KEY_SUM_BITS'(count_m1);
      fail_copy = fail_copy
          || (word.kw[write].en && word.kw[write].copy && last_source[SRC_SUM_BITS-1]);
      fail_key = fail_key || (word.kw[write].en && last_key[KEY_SUM_BITS-1]);
      fail_source = fail_source || (word.kw[write].en && !word.kw[write].copy
          && (word.kw[write].src > LAST_VALUE_SRC));
    end
    if ((word.ctrl.sel_src > RES_ITE) || (word.ctrl.size_src > RES_ITE)) begin
      fail_source = 1'b1;
    end
  end

  always_comb begin
    fail_opcode = 1'b0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      for (int op = 0; op < OP_COUNT; op++) begin
        fail_opcode = fail_opcode || (word.pipe[pipe].op[op] > OP_CTZ);
      end
    end
  end

  // Last gathered bit, bit_off + 8S x width_m1 with 8S = 8 << stride
  logic [     BIT_OFF_BITS-1:0] stride_bit_off;
  logic [       WIDTH_BITS-1:0] stride_width_m1;
  logic                         stride_en;
  logic [STRIDE_SHIFT_BITS-1:0] stride_shift;
  logic [  GATHER_SUM_BITS-1:0] last_gathered;

  always_comb begin
    stride_bit_off = word.ext[word.stride_field].bit_off;
    stride_width_m1 = word.ext[word.stride_field].width_m1;
    stride_en = word.ext[word.stride_field].en;
    stride_shift = STRIDE_SHIFT_BITS'(word.stride) + STRIDE_SHIFT_BASE;
    last_gathered   = GATHER_SUM_BITS'(stride_bit_off)
        + (GATHER_SUM_BITS'(stride_width_m1) << stride_shift);
    fail_stride     = (word.stride != STRIDE_NONE)
        && (!stride_en || (last_gathered > GATHER_SUM_BITS'(REGION_BITS - 1)));
  end

  // Rules 2 to 6 and 9 apply to valid words only, so they never meet REACH.
  // ECC hides every other rule of the word.
  always_comb begin
    if (entry_uncorrectable_r) begin
      word_rule = RULE_ECC;
    end else if (!word.ctrl.valid) begin
      word_rule = word_reached ? RULE_REACH : RULE_NONE;
    end else if (fail_extract) begin
      word_rule = RULE_EXTRACT;
    end else if (fail_copy) begin
      word_rule = RULE_COPY;
    end else if (fail_key) begin
      word_rule = RULE_KEY;
    end else if (fail_opcode) begin
      word_rule = RULE_OPCODE;
    end else if (fail_source) begin
      word_rule = RULE_SOURCE;
    end else if (fail_stride) begin
      word_rule = RULE_STRIDE;
    end else begin
      word_rule = RULE_NONE;
    end
  end

  always_comb begin
    entry_rule = RULE_NONE;
    if (is_word) begin
      entry_rule = word_rule;
    end else if (is_tc_entry && tc_entry.valid && (tc_entry.action == ACT_ILLEGAL)) begin
      entry_rule = RULE_ACTION;
    end
  end

  // ===========================================================================
  // First failure
  // ===========================================================================
  nwl_rule_e                     rule_r;
  logic      [    STEP_BITS-1:0] rule_step_r;
  logic      [TC_INDEX_BITS-1:0] rule_index_r;
  logic                          failed_r;
  nwl_rule_e                     first_rule_r;
  logic      [    STEP_BITS-1:0] first_step_r;
  logic      [TC_INDEX_BITS-1:0] first_index_r;

  always_ff @(posedge i_clk) begin
    rule_step_r  <= entry_tag_r.step;
    rule_index_r <= entry_tag_r.index;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rule_r        <= RULE_NONE;
      failed_r      <= 1'b0;
      first_rule_r  <= RULE_NONE;
      first_step_r  <= '0;
      first_index_r <= '0;
    end else begin
      rule_r <= entry_rule;
      if (i_start) begin
        failed_r      <= 1'b0;
        first_rule_r  <= RULE_NONE;
        first_step_r  <= '0;
        first_index_r <= '0;
      end else if (!failed_r && (rule_r != RULE_NONE)) begin
        failed_r      <= 1'b1;
        first_rule_r  <= rule_r;
        first_step_r  <= rule_step_r;
        first_index_r <= rule_index_r;
      end
    end
  end

  // ===========================================================================
  // CRC
  // ===========================================================================
  logic [CRC_BITS-1:0] crc;

  nwl_check_crc u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_init (i_start),
      .i_valid(entry_tag_r.valid),
      .i_data (entry_data_r),
      .o_crc  (crc)
  );

  // ===========================================================================
  // Result
  // ===========================================================================
  logic           done_r;
  nwl_check_res_t result_r;

  always_comb begin
    o_finish_result       = '0;
    o_finish_result.crc   = crc;
    o_finish_result.index = first_index_r;
    o_finish_result.step  = first_step_r;
    o_finish_result.rule  = first_rule_r;
    o_finish_result.pass  = !failed_r;
    o_finish_result.bank  = bank_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r   <= 1'b0;
      result_r <= '0;
    end else begin
      if (i_start) begin
        done_r <= 1'b0;
      end else if (finish) begin
        done_r   <= 1'b1;
        result_r <= o_finish_result;
      end
    end
  end

  assign o_busy   = busy_r;
  assign o_finish = finish;
  assign o_done   = done_r;
  assign o_result = result_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_req_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_req.valid |-> o_busy);

  a_req_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_req.valid |-> !o_tbl_req.write);

  a_ecc_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (arrive_tag.valid && (arrive_tag.table_id != TBL_UCODE)) |-> (i_tbl_ecc == '0));

  a_req_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_busy && o_tbl_req.valid) |-> !i_bank_in_use[o_tbl_req.bank]);

  // Cycles since the last start, saturating
  logic                  started_r;
  logic [COUNT_BITS-1:0] start_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r   <= 1'b0;
      start_age_r <= '0;
    end else if (i_start) begin
      started_r   <= 1'b1;
      start_age_r <= COUNT_BITS'(1);
    end else if (start_age_r != '1) begin
      start_age_r <= start_age_r + COUNT_BITS'(1);
    end
  end

  a_finish_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(CHECK_CYCLES-1) o_finish);

  a_finish_from_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_finish |-> (started_r && (start_age_r == LAST_COUNT)));

  a_finish_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_finish |-> o_busy);

  a_issue_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> !issue_r.valid);

  // Static checks
  if (RESULT_READY > CHECK_CYCLES - 1) begin : g_time_check
    $error("The check pipeline does not end within CHECK_CYCLES");
  end
`endif

endmodule
