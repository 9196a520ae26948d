// =============================================================================
// nwl_step.sv : One header step of one engine
// =============================================================================

module nwl_step
  import nwl_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [STEP_BITS-1:0] i_step,

    input  logic     i_ctx_valid,
    input  nwl_ctx_t i_ctx,
    output logic     o_ctx_valid,
    output nwl_ctx_t o_ctx,

    output logic                     o_uc_rd_en,
    output logic                     o_uc_bank,
    output logic [UC_INDEX_BITS-1:0] o_uc_index,
    input  logic [      UC_BITS-1:0] i_uc_word,
    input  logic                     i_uc_ecc_uncorrectable,

    output logic [  TC_KEY_BITS-1:0] o_tc_key,
    output logic                     o_tc_bank,
    input  logic                     i_tc_hit,
    input  logic [              1:0] i_tc_action,
    input  logic [UC_INDEX_BITS-1:0] i_tc_next_index
);

  localparam int LAST_CYCLE = STEP_CYCLES - 1;
  localparam int END_BITS = BIT_OFF_BITS + 1;
  localparam int REACH_TREE = 16;
  localparam int TREE_LEVELS = $clog2(REACH_TREE);
  localparam int ROOM_BITS = OFFSET_BITS + 1;
  localparam int SUM_BITS = OFFSET_BITS + 1;
  localparam logic [OFFSET_BITS-1:0] LAST_WIN_BYTE = OFFSET_BITS'(WIN_BYTES - 1);
  localparam logic [OFFSET_BITS-1:0] OFFSET_MAX = '1;
  localparam logic [STEP_BITS-1:0] LAST_STEP = STEP_BITS'(STEP_COUNT - 1);

  // ===========================================================================
  // Context pipeline
  // ===========================================================================
  logic     [LAST_CYCLE:1] valid_r;
  logic     [LAST_CYCLE:1] active_r;
  nwl_ctx_t [LAST_CYCLE:1] ctx_r;
  logic                    in_active;

  assign in_active = i_ctx_valid && (i_ctx.state == ST_ACTIVE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      active_r <= '0;
    end else begin
      valid_r  <= {valid_r[LAST_CYCLE-1:1], i_ctx_valid};
      active_r <= {active_r[LAST_CYCLE-1:1], in_active};
    end
  end

  // Loads only on a valid beat, which keeps the window flops quiet when idle
  always_ff @(posedge i_clk) begin
    if (i_ctx_valid) begin
      ctx_r[1] <= i_ctx;
    end
    for (int cycle = 2; cycle <= LAST_CYCLE; cycle++) begin
      if (valid_r[cycle-1]) begin
        ctx_r[cycle] <= ctx_r[cycle-1];
      end
    end
  end

  // ===========================================================================
  // Cycle 1: microcode read
  // ===========================================================================
  assign o_uc_rd_en = in_active;
  assign o_uc_bank  = i_ctx.epoch[0];
  assign o_uc_index = i_ctx.index;

  // ===========================================================================
  // Cycle 2: word decode
  // ===========================================================================
  nwl_uc_word_t word;
  nwl_uc_word_t word_r2;
  logic         ecc_r2;

  assign word = nwl_uc_word_t'(i_uc_word);

  always_ff @(posedge i_clk) begin
    word_r2 <= word;
    ecc_r2  <= i_uc_ecc_uncorrectable;
  end

  // ===========================================================================
  // Cycle 3: locate, reach
  // ===========================================================================
  logic [ REGION_BITS-1:0] region;
  logic [REGION_BYTES-1:0] avail;

  nwl_loc u_loc (
      .i_clk       (i_clk),
      .i_window    (ctx_r[2].window),
      .i_win_len   (ctx_r[2].win_len),
      .i_offset    (ctx_r[2].offset),
      .i_region_off(word_r2.ctrl.region_off),
      .o_region    (region),
      .o_avail     (avail)
  );

  // Look-ahead and strided fields have no reach
  logic [REACH_TREE-1:0][REACH_BITS-1:0] reach_item;

  always_comb begin
    reach_item = '0;
    for (int field = 0; field < FIELD_COUNT; field++) begin
      logic [END_BITS-1:0] end_bit;
      logic                strided;
      end_bit = END_BITS'(word_r2.ext[field].bit_off) + END_BITS'(word_r2.ext[field].width_m1)
          + END_BITS'(8);
      strided = (word_r2.stride != STRIDE_NONE) && (int'(word_r2.stride_field) == field);
      if (word_r2.ext[field].en && !word_r2.ext[field].look && !strided) begin
        reach_item[field] = REACH_BITS'(word_r2.ctrl.region_off) + REACH_BITS'(end_bit >> 3);
      end
    end
    for (int write = 0; write < KW_COUNT; write++) begin
      if (word_r2.kw[write].en && word_r2.kw[write].copy) begin
        reach_item[FIELD_COUNT+write] = REACH_BITS'(word_r2.ctrl.region_off)
            + REACH_BITS'(word_r2.kw[write].src) + REACH_BITS'(word_r2.kw[write].count_m1)
            + REACH_BITS'(1);
      end
    end
  end

  logic                                              ecc_r3;
  logic                                              invalid_r3;
  logic         [     TYPE_BITS-1:0]                 hdr_type_r3;
  logic                                              map_en_r3;
  logic                                              csum_en_r3;
  logic         [    REACH_TREE-1:0][REACH_BITS-1:0] reach_item_r3;
  nwl_uc_ext_t  [   FIELD_COUNT-1:0]                 ext_r3;
  nwl_stride_e                                       stride_r3;
  logic         [FIELD_SEL_BITS-1:0]                 stride_field_r3;
  nwl_uc_kw_t   [      KW_COUNT-1:0]                 kw_r3;
  nwl_uc_pipe_t [    PIPE_COUNT-1:0]                 pipe_r3;
  logic         [   CONST_COUNT-1:0][CONST_BITS-1:0] const_r3;
  logic         [               2:0]                 sel_src_r3;
  logic         [               2:0]                 size_src_r3;

  always_ff @(posedge i_clk) begin
    ecc_r3          <= ecc_r2;
    invalid_r3      <= !word_r2.ctrl.valid;
    hdr_type_r3     <= word_r2.ctrl.hdr_type;
    map_en_r3       <= word_r2.ctrl.map_en;
    csum_en_r3      <= word_r2.ctrl.csum_en;
    reach_item_r3   <= reach_item;
    ext_r3          <= word_r2.ext;
    stride_r3       <= nwl_stride_e'(word_r2.stride);
    stride_field_r3 <= word_r2.stride_field;
    kw_r3           <= word_r2.kw;
    pipe_r3         <= word_r2.pipe;
    const_r3        <= word_r2.consts;
    sel_src_r3      <= word_r2.ctrl.sel_src;
    size_src_r3     <= word_r2.ctrl.size_src;
  end

  // ===========================================================================
  // Cycle 4: extract, copy bytes, checksum, reach
  // ===========================================================================
  logic [FIELD_COUNT-1:0][FIELD_BITS-1:0] field;
  logic [FIELD_COUNT-1:0]                 field_touch;
  logic                                   copy_touch;
  logic [ PIPE_COUNT-1:0][VALUE_BITS-1:0] pipe_result;
  logic [SELECT_BITS-1:0]                 select;
  logic [ VALUE_BITS-1:0]                 size;
  logic                                   apply;
  logic [   KEY_BITS-1:0]                 key_nxt;

  nwl_ext u_ext (
      .i_clk          (i_clk),
      .i_region       (region),
      .i_avail        (avail),
      .i_ext          (ext_r3),
      .i_stride       (stride_r3),
      .i_stride_field (stride_field_r3),
      .o_field        (field),
      .o_touch_unavail(field_touch)
  );

  nwl_key u_key (
      .i_clk       (i_clk),
      .i_kw        (kw_r3),
      .i_const     (const_r3),
      .i_region    (region),
      .i_avail     (avail),
      .i_field     (field),
      .o_copy_touch(copy_touch),
      .i_result    (pipe_result),
      .i_key       (ctx_r[LAST_CYCLE].key),
      .i_apply     (apply),
      .o_key       (key_nxt)
  );

  // Checksum of every size, selected in cycle 8
  logic csum_pass;
  logic csum_touch;

  nwl_csum u_csum (
      .i_clk          (i_clk),
      .i_region       (region),
      .i_avail        (avail),
      .i_size         (size),
      .o_pass         (csum_pass),
      .o_touch_unavail(csum_touch)
  );

  // Largest reach
  logic [ TREE_LEVELS:0][REACH_TREE-1:0][REACH_BITS-1:0] reach_tree;
  logic [REACH_BITS-1:0]                                 reach;

  always_comb begin
    reach_tree    = '0;
    reach_tree[0] = reach_item_r3;
    for (int level = 1; level <= TREE_LEVELS; level++) begin
      for (int node = 0; node < (REACH_TREE >> level); node++) begin
        if (reach_tree[level-1][2*node] > reach_tree[level-1][2*node+1]) begin
          reach_tree[level][node] = reach_tree[level-1][2*node];
        end else begin
          reach_tree[level][node] = reach_tree[level-1][2*node+1];
        end
      end
    end
    reach = reach_tree[TREE_LEVELS][0];
  end

  logic                                           ecc_r4;
  logic                                           invalid_r4;
  logic         [  TYPE_BITS-1:0]                 hdr_type_r4;
  logic                                           map_en_r4;
  logic                                           csum_en_r4;
  logic         [ REACH_BITS-1:0]                 reach_r4;
  logic         [FIELD_COUNT-1:0]                 field_en_r4;
  nwl_uc_pipe_t [ PIPE_COUNT-1:0]                 pipe_r4;
  logic         [CONST_COUNT-1:0][CONST_BITS-1:0] const_r4;
  logic         [            2:0]                 sel_src_r4;
  logic         [            2:0]                 size_src_r4;

  always_ff @(posedge i_clk) begin
    ecc_r4      <= ecc_r3;
    invalid_r4  <= invalid_r3;
    hdr_type_r4 <= hdr_type_r3;
    map_en_r4   <= map_en_r3;
    csum_en_r4  <= csum_en_r3;
    reach_r4    <= reach;
    for (int field_index = 0; field_index < FIELD_COUNT; field_index++) begin
      field_en_r4[field_index] <= ext_r3[field_index].en;
    end
    pipe_r4     <= pipe_r3;
    const_r4    <= const_r3;
    sel_src_r4  <= sel_src_r3;
    size_src_r4 <= size_src_r3;
  end

  // ===========================================================================
  // Cycle 5: operands, touch flags
  // ===========================================================================
  nwl_alu u_alu (
      .i_clk     (i_clk),
      .i_field   (field),
      .i_pipe    (pipe_r4),
      .i_const   (const_r4),
      .i_sel_src (sel_src_r4),
      .i_size_src(size_src_r4),
      .i_offset  (ctx_r[4].offset),
      .i_win_len (ctx_r[4].win_len),
      .i_port    (ctx_r[4].port),
      .o_result  (pipe_result),
      .o_select  (select),
      .o_size    (size)
  );

  logic                  ecc_r5;
  logic                  invalid_r5;
  logic                  touch_r5;
  logic [ TYPE_BITS-1:0] hdr_type_r5;
  logic                  map_en_r5;
  logic                  csum_en_r5;
  logic [REACH_BITS-1:0] reach_r5;

  always_ff @(posedge i_clk) begin
    ecc_r5      <= ecc_r4;
    invalid_r5  <= invalid_r4;
    touch_r5    <= ((field_touch & field_en_r4) != '0) || copy_touch;
    hdr_type_r5 <= hdr_type_r4;
    map_en_r5   <= map_en_r4;
    csum_en_r5  <= csum_en_r4;
    reach_r5    <= reach_r4;
  end

  // ===========================================================================
  // Cycle 6: exceptions known before the size
  // ===========================================================================
  nwl_exc_kind_e early_kind;

  always_comb begin
    if (ecc_r5) begin
      early_kind = EXC_ECC;
    end else if (invalid_r5) begin
      early_kind = EXC_UNKNOWN;
    end else if (!ctx_r[5].long_pkt && touch_r5) begin
      early_kind = EXC_TRUNCATED;
    end else if (ctx_r[5].long_pkt && (touch_r5 || (ctx_r[5].offset > LAST_WIN_BYTE))) begin
      early_kind = EXC_WINDOW;
    end else begin
      early_kind = EXC_NONE;
    end
  end

  nwl_exc_kind_e                  early_kind_r6;
  logic          [ TYPE_BITS-1:0] exc_type_r6;
  logic          [ TYPE_BITS-1:0] hdr_type_r6;
  logic                           map_en_r6;
  logic                           csum_en_r6;
  logic          [REACH_BITS-1:0] reach_r6;

  always_ff @(posedge i_clk) begin
    early_kind_r6 <= early_kind;
    exc_type_r6   <= (ecc_r5 || invalid_r5) ? '0 : hdr_type_r5;
    hdr_type_r6   <= hdr_type_r5;
    map_en_r6     <= map_en_r5;
    csum_en_r6    <= csum_en_r5;
    reach_r6      <= reach_r5;
  end

  // ===========================================================================
  // Cycle 7: window room, record offset, map slot
  // ===========================================================================
  logic [ROOM_BITS-1:0]    room;
  logic [MAP_OFF_BITS-1:0] offset_sat;
  logic [MAP_COUNT-1:0]    map_slot;

  always_comb begin
    room = ROOM_BITS'(ctx_r[6].win_len) - ROOM_BITS'(ctx_r[6].offset);
    if (ctx_r[6].offset[OFFSET_BITS-1:MAP_OFF_BITS] != '0) begin
      offset_sat = '1;
    end else begin
      offset_sat = ctx_r[6].offset[MAP_OFF_BITS-1:0];
    end
    for (int slot = 0; slot < MAP_COUNT; slot++) begin
      map_slot[slot] = map_en_r6 && (int'(ctx_r[6].map_count) == slot);
    end
  end

  nwl_exc_kind_e                    early_kind_r7;
  logic          [   TYPE_BITS-1:0] exc_type_r7;
  logic          [   TYPE_BITS-1:0] hdr_type_r7;
  logic                             map_en_r7;
  logic                             csum_en_r7;
  logic          [  REACH_BITS-1:0] reach_r7;
  logic                             room_short_r7;
  logic          [  REACH_BITS-1:0] room_r7;
  logic          [MAP_OFF_BITS-1:0] offset_sat_r7;
  logic          [   MAP_COUNT-1:0] map_slot_r7;

  // Room is below 256 whenever it is not negative
  always_ff @(posedge i_clk) begin
    early_kind_r7 <= early_kind_r6;
    exc_type_r7   <= exc_type_r6;
    hdr_type_r7   <= hdr_type_r6;
    map_en_r7     <= map_en_r6;
    csum_en_r7    <= csum_en_r6;
    reach_r7      <= reach_r6;
    room_short_r7 <= room[ROOM_BITS-1];
    room_r7       <= room[REACH_BITS-1:0];
    offset_sat_r7 <= offset_sat;
    map_slot_r7   <= map_slot;
  end

  logic unused_room_bits;
  assign unused_room_bits = ^room[ROOM_BITS-2:REACH_BITS];

  // ===========================================================================
  // Cycle 8: transition, step exceptions, outcome
  // ===========================================================================
  nwl_ctx_t                        ctx_last;
  logic                            size_high;
  logic                            size_over;
  logic                            malformed;
  logic                            size_zero;
  logic          [   SUM_BITS-1:0] offset_sum;
  logic          [OFFSET_BITS-1:0] next_offset;
  logic                            action_continue;
  logic                            action_done;
  nwl_exc_kind_e                   kind;

  assign ctx_last  = ctx_r[LAST_CYCLE];
  assign o_tc_key  = {hdr_type_r7, select};
  assign o_tc_bank = ctx_last.epoch[0];

  // Size checks
  always_comb begin
    size_high  = size[VALUE_BITS-1:REACH_BITS] != '0;
    size_over  = room_short_r7 || size_high || (size[REACH_BITS-1:0] > room_r7);
    malformed  = !size_high && (size[REACH_BITS-1:0] < reach_r7);
    size_zero  = size == '0;
    offset_sum = SUM_BITS'(ctx_last.offset) + SUM_BITS'(size[OFFSET_BITS-1:0]);
    if ((size[VALUE_BITS-1:OFFSET_BITS] != '0) || offset_sum[OFFSET_BITS]) begin
      next_offset = OFFSET_MAX;
    end else begin
      next_offset = offset_sum[OFFSET_BITS-1:0];
    end
  end

  // Exception priority
  always_comb begin
    action_continue = i_tc_hit && (i_tc_action == ACT_CONTINUE);
    action_done     = i_tc_hit && (i_tc_action == ACT_DONE);
    if (early_kind_r7 != EXC_NONE) begin
      kind = early_kind_r7;
    end else if (!ctx_last.long_pkt && (size_over || (csum_en_r7 && csum_touch))) begin
      kind = EXC_TRUNCATED;
    end else if (ctx_last.long_pkt && csum_en_r7 && csum_touch) begin
      kind = EXC_WINDOW;
    end else if (!action_continue && !action_done) begin
      kind = EXC_UNKNOWN;
    end else if (malformed) begin
      kind = EXC_MALFORMED;
    end else if (action_continue && size_zero) begin
      kind = EXC_NO_PROGRESS;
    end else if (csum_en_r7 && !csum_pass) begin
      kind = EXC_CHECKSUM;
    end else if (action_continue && (i_step == LAST_STEP)) begin
      kind = EXC_DEPTH;
    end else begin
      kind = EXC_NONE;
    end
  end

  assign apply = active_r[LAST_CYCLE] && (kind == EXC_NONE);

  // Context update
  nwl_ctx_t ctx_nxt;

  always_comb begin
    ctx_nxt     = ctx_last;
    ctx_nxt.key = key_nxt;
    if (active_r[LAST_CYCLE] && (kind != EXC_NONE)) begin
      ctx_nxt.state        = ST_EXCEPT;
      ctx_nxt.exc.kind     = kind;
      ctx_nxt.exc.step     = i_step;
      ctx_nxt.exc.hdr_type = exc_type_r7;
      ctx_nxt.exc.offset   = offset_sat_r7;
    end
    if (apply) begin
      ctx_nxt.offset = next_offset;
      for (int slot = 0; slot < MAP_COUNT; slot++) begin
        if (map_slot_r7[slot]) begin
          ctx_nxt.map[slot].hdr_type = hdr_type_r7;
          ctx_nxt.map[slot].offset   = ctx_last.offset[MAP_OFF_BITS-1:0];
        end
      end
      ctx_nxt.map_count = ctx_last.map_count + MAP_CNT_BITS'(map_en_r7);
      if (action_continue) begin
        ctx_nxt.index = i_tc_next_index;
      end else begin
        ctx_nxt.state = ST_DONE;
      end
    end
  end

  logic valid_r8;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r8 <= 1'b0;
    end else begin
      valid_r8 <= valid_r[LAST_CYCLE];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[LAST_CYCLE]) begin
      o_ctx <= ctx_nxt;
    end
  end

  assign o_ctx_valid = valid_r8;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if ($bits(nwl_uc_word_t) != UC_BITS) begin : g_word_check
    $error("The microcode word layout does not fill UC_BITS");
  end

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_valid |-> (i_ctx.state inside {ST_ACTIVE, ST_DONE, ST_EXCEPT}));

  a_exc_with_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_valid |-> ((i_ctx.state == ST_EXCEPT) == (i_ctx.exc.kind != EXC_NONE)));

  // One map entry per step at most
  a_map_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_active |-> (int'(i_ctx.map_count) <= int'(i_step)));

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_valid |-> ##STEP_CYCLES o_ctx_valid);

  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_valid |-> $past(
      i_ctx_valid, STEP_CYCLES
  ));

  a_pass_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ctx_valid && (i_ctx.state != ST_ACTIVE)) |-> ##STEP_CYCLES (o_ctx == $past(
      i_ctx, STEP_CYCLES
  )));

  a_exc_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ctx_valid |-> ((o_ctx.state == ST_EXCEPT) == (o_ctx.exc.kind != EXC_NONE)));

  // Available region bytes form a prefix, as the count of nwl_csum requires
  a_avail_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] |-> (((avail + REGION_BYTES'(1'b1)) & avail) == '0));

  // Region copies of nwl_key stay inside the region, as the check's COPY rule
  // admits no other word into a committed bank. A word with an uncorrectable
  // error is not used.
  for (genvar write = 0; write < KW_COUNT; write++) begin : g_copy_check
    a_copy_in_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (active_r[3] && !ecc_r3 && !invalid_r3 && kw_r3[write].en && kw_r3[write].copy)
        |-> ((int'(kw_r3[write].src) + int'(kw_r3[write].count_m1) + 1) <= REGION_BYTES));
  end
`endif

endmodule
