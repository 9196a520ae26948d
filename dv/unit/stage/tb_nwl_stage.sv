// =============================================================================
// tb_nwl_stage.sv : Header step unit testbench against a step model
// =============================================================================

module tb_nwl_stage;
  import nwl_pkg::*;
  import nwl_tb_unit_pkg::*;
  import nwl_tb_secded_pkg::*;

  localparam int DUT_COUNT = 2;
  localparam int LAST_STEP = STEP_COUNT - 1;
  localparam int RANDOM_COUNT = 10000;
  localparam int CSUM_RANDOM_COUNT = 2500;
  localparam int TIMEOUT = 200000;

  // ===========================================================================
  // Clock, reset, devices
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic         [DUT_COUNT-1:0][ ENGINE_COUNT-1:0] ctx_valid_in;
  nwl_ctx_t     [DUT_COUNT-1:0][ ENGINE_COUNT-1:0] ctx_in;
  logic         [DUT_COUNT-1:0][ ENGINE_COUNT-1:0] ctx_valid_out;
  nwl_ctx_t     [DUT_COUNT-1:0][ ENGINE_COUNT-1:0] ctx_out;
  nwl_tbl_req_t                                    tbl_req = '0;
  logic         [DUT_COUNT-1:0][TBL_DATA_BITS-1:0] tbl_rdata;
  nwl_ecc_evt_t [DUT_COUNT-1:0]                    tbl_ecc;
  nwl_ecc_evt_t [DUT_COUNT-1:0][ ENGINE_COUNT-1:0] ecc_evt;

  // Device 0 is step 0, device 1 is the last step
  nwl_stage u_stage_first (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_step     (STEP_BITS'(0)),
      .i_ctx_valid(ctx_valid_in[0]),
      .i_ctx      (ctx_in[0]),
      .o_ctx_valid(ctx_valid_out[0]),
      .o_ctx      (ctx_out[0]),
      .i_tbl_req  (tbl_req),
      .o_tbl_rdata(tbl_rdata[0]),
      .o_tbl_ecc  (tbl_ecc[0]),
      .o_ecc_evt  (ecc_evt[0])
  );

  nwl_stage u_stage_last (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_step     (STEP_BITS'(LAST_STEP)),
      .i_ctx_valid(ctx_valid_in[1]),
      .i_ctx      (ctx_in[1]),
      .o_ctx_valid(ctx_valid_out[1]),
      .o_ctx      (ctx_out[1]),
      .i_tbl_req  (tbl_req),
      .o_tbl_rdata(tbl_rdata[1]),
      .o_tbl_ecc  (tbl_ecc[1]),
      .o_ecc_evt  (ecc_evt[1])
  );

  function automatic int dut_step(input int dut);
    return (dut == 0) ? 0 : LAST_STEP;
  endfunction

  // ===========================================================================
  // Error reporting
  // ===========================================================================
  int errors = 0;
  int checks = 0;

  function automatic void fail(input string msg);
    count_error(errors, 20, $sformatf("ERROR: %s", msg));
  endfunction

  // ===========================================================================
  // Table images written by the testbench
  // ===========================================================================
  nwl_uc_word_t uc_image[DUT_COUNT][BANK_COUNT][UC_DEPTH];

  // Copies with an uncorrectable error, and the engine the model steps for
  bit uc_uncorrectable[DUT_COUNT][BANK_COUNT][ENGINE_COUNT][UC_DEPTH];
  int model_engine = 0;
  nwl_tc_entry_t tc_image[DUT_COUNT][BANK_COUNT][TC_ENTRIES];

  // ===========================================================================
  // Table access
  // ===========================================================================
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Requests leave one per cycle from a queue, reads carry their expected data
  typedef struct {
    nwl_tbl_req_t             request;
    int                       dut;
    logic [TBL_DATA_BITS-1:0] expect_data;
    nwl_ecc_evt_t             expect_ecc;
  } access_t;

  access_t                          access_queue[        $];
  int                               read_due    [DUT_COUNT] [$];
  logic         [TBL_DATA_BITS-1:0] read_expect [DUT_COUNT] [$];
  nwl_ecc_evt_t                     ecc_expect  [DUT_COUNT] [$];

  always @(posedge clk) begin
    tbl_req <= '0;
    if (rst_n && (access_queue.size() != 0)) begin
      access_t access;
      access = access_queue.pop_front();
      tbl_req <= access.request;
      if (!access.request.write) begin
        read_due[access.dut].push_back(cycle + 1 + TBL_RD_LATENCY);
        read_expect[access.dut].push_back(access.expect_data);
        ecc_expect[access.dut].push_back(access.expect_ecc);
      end
    end
  end

  // Every other cycle the data output must be zero
  always @(posedge clk) begin
    if (rst_n) begin
      for (int dut = 0; dut < DUT_COUNT; dut++) begin
        if ((read_due[dut].size() != 0) && (read_due[dut][0] == cycle)) begin
          checks++;
          if (tbl_rdata[dut] !== read_expect[dut][0]) begin
            fail($sformatf(
                 "table read dut %0d cycle %0d: got %h expected %h",
                 dut,
                 cycle,
                 tbl_rdata[dut],
                 read_expect[dut][0]
                 ));
          end
          if (tbl_ecc[dut] !== ecc_expect[dut][0]) begin
            fail($sformatf(
                 "table read dut %0d cycle %0d: ECC event %h expected %h",
                 dut,
                 cycle,
                 tbl_ecc[dut],
                 ecc_expect[dut][0]
                 ));
          end
          void'(read_due[dut].pop_front());
          void'(read_expect[dut].pop_front());
          void'(ecc_expect[dut].pop_front());
        end else if (tbl_rdata[dut] !== '0 || tbl_ecc[dut] !== '0) begin
          fail($sformatf("table read data or ECC event not zero, dut %0d cycle %0d", dut, cycle));
        end
      end
    end
  end

  function automatic void tbl_access(input logic write, input nwl_table_e table_id, input int dut,
                                     input int bank, input int index,
                                     input logic [TBL_DATA_BITS-1:0] data);
    access_t access;
    access.request          = '0;
    access.request.valid    = 1'b1;
    access.request.write    = write;
    access.request.table_id = table_id;
    access.request.bank     = 1'(bank);
    access.request.step     = STEP_BITS'(dut_step(dut));
    access.request.index    = TC_INDEX_BITS'(index);
    access.request.wdata    = write ? data : {TBL_DATA_BITS{1'b1}};
    access.dut              = dut;
    access.expect_data      = data;
    access.expect_ecc       = '0;
    access_queue.push_back(access);
  endfunction

  function automatic void write_uc(input int dut, input int bank, input int index,
                                   input nwl_uc_word_t word);
    uc_image[dut][bank][index] = word;
    tbl_access(1'b1, TBL_UCODE, dut, bank, index, TBL_DATA_BITS'(word));
  endfunction

  function automatic void write_tc(input int dut, input int bank, input int index,
                                   input nwl_tc_entry_t entry);
    tc_image[dut][bank][index] = entry;
    tbl_access(1'b1, TBL_TCAM, dut, bank, index, TBL_DATA_BITS'(entry));
  endfunction

  // Unused entry bits read as zero
  function automatic void read_back(input nwl_table_e table_id, input int dut, input int bank,
                                    input int index);
    if (table_id == TBL_UCODE) begin
      tbl_access(1'b0, table_id, dut, bank, index, TBL_DATA_BITS'(uc_image[dut][bank][index]));
    end else begin
      tbl_access(1'b0, table_id, dut, bank, index, TBL_DATA_BITS'(tc_image[dut][bank][index]));
    end
  endfunction

  task automatic wait_tables();
    while (access_queue.size() != 0) begin
      @(posedge clk);
    end
    repeat (TBL_RD_LATENCY + 2) @(posedge clk);
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      if (read_due[dut].size() != 0) begin
        fail($sformatf("dut %0d: %0d table reads never answered", dut, read_due[dut].size()));
      end
    end
  endtask

  // ===========================================================================
  // Microcode word and entry builders
  // ===========================================================================
  function automatic nwl_uc_word_t uc_new(input int hdr_type, input int region_off,
                                          input bit map_en, input int sel_src, input int size_src);
    nwl_uc_word_t word;
    word                 = '0;
    word.ctrl.valid      = 1'b1;
    word.ctrl.hdr_type   = TYPE_BITS'(hdr_type);
    word.ctrl.region_off = REGION_OFF_BITS'(region_off);
    word.ctrl.map_en     = map_en;
    word.ctrl.sel_src    = 3'(sel_src);
    word.ctrl.size_src   = 3'(size_src);
    return word;
  endfunction

  function automatic nwl_uc_word_t uc_field(input nwl_uc_word_t word, input int index,
                                            input int bit_off, input int width, input bit look);
    word.ext[index].en       = 1'b1;
    word.ext[index].look     = look;
    word.ext[index].bit_off  = BIT_OFF_BITS'(bit_off);
    word.ext[index].width_m1 = WIDTH_BITS'(width - 1);
    return word;
  endfunction

  // Operands a0..a4 and operations op1..op4
  function automatic nwl_uc_word_t uc_pipe(
      input nwl_uc_word_t word, input int pipe, input nwl_opnd_e a0, input nwl_opcode_e op1,
      input nwl_opnd_e a1, input nwl_opcode_e op2, input nwl_opnd_e a2);
    word.pipe[pipe].opnd[0] = a0;
    word.pipe[pipe].opnd[1] = a1;
    word.pipe[pipe].opnd[2] = a2;
    word.pipe[pipe].opnd[3] = OPND_ZERO;
    word.pipe[pipe].opnd[4] = OPND_ZERO;
    word.pipe[pipe].op[0]   = op1;
    word.pipe[pipe].op[1]   = op2;
    word.pipe[pipe].op[2]   = OP_PASS;
    word.pipe[pipe].op[3]   = OP_PASS;
    return word;
  endfunction

  function automatic nwl_uc_word_t uc_kw(input nwl_uc_word_t word, input int index, input bit copy,
                                         input int src, input int key_off, input int count);
    word.kw[index].en       = 1'b1;
    word.kw[index].copy     = copy;
    word.kw[index].src      = KW_SRC_BITS'(src);
    word.kw[index].key_off  = KEY_OFF_BITS'(key_off);
    word.kw[index].count_m1 = KW_COUNT_BITS'(count - 1);
    return word;
  endfunction

  function automatic nwl_uc_word_t uc_const(input nwl_uc_word_t word, input int c0, input int c1,
                                            input int c2);
    word.consts[0] = CONST_BITS'(c0);
    word.consts[1] = CONST_BITS'(c1);
    word.consts[2] = CONST_BITS'(c2);
    return word;
  endfunction

  function automatic nwl_tc_entry_t tc_new(input int hdr_type, input longint select_value,
                                           input longint select_mask, input nwl_action_e action,
                                           input int next_index);
    nwl_tc_entry_t entry;
    entry.valid      = 1'b1;
    entry.action     = action;
    entry.next_index = UC_INDEX_BITS'(next_index);
    entry.value      = {TYPE_BITS'(hdr_type), SELECT_BITS'(select_value)};
    entry.mask       = {{TYPE_BITS{1'b1}}, SELECT_BITS'(select_mask)};
    return entry;
  endfunction

  // ===========================================================================
  // Step model, written from the Programming Reference
  // ===========================================================================
  function automatic logic [31:0] model_operand(input int code,
                                                input logic [FIELD_COUNT-1:0][31:0] field,
                                                input nwl_uc_word_t word, input nwl_ctx_t ctx);
    case (code)
      0, 1, 2, 3, 4, 5, 6, 7: return field[code];
      8: return 32'(word.consts[0]);
      9: return 32'(word.consts[1]);
      10: return 32'(word.consts[2]);
      11: return {word.consts[1], word.consts[0]};
      12: return 32'd0;
      13: return 32'(ctx.offset);
      14: return 32'(ctx.win_len);
      default: return 32'(ctx.port);
    endcase
  endfunction

  function automatic logic [31:0] model_choose(
      input int code, input logic [PIPE_COUNT-1:0][31:0] pipe, input logic [31:0] const_value);
    case (code)
      0: return pipe[0];
      1: return pipe[1];
      2: return pipe[2];
      3: return const_value;
      4: return (pipe[0] != 0) ? pipe[1] : pipe[2];
      default: return 32'd0;
    endcase
  endfunction

  // Word by word with end-around carry, an odd count padded with a zero byte
  function automatic logic [15:0] model_csum(input logic [7:0] region[REGION_BYTES],
                                             input int count);
    logic [16:0] sum;
    logic [15:0] word;
    sum = '0;
    for (int i = 0; i < count; i += 2) begin
      word = {region[i], (i + 1 < count) ? region[i+1] : 8'h00};
      sum  = {1'b0, sum[15:0]} + {1'b0, word};
      sum  = {1'b0, sum[15:0]} + 17'(sum[16]);
    end
    return sum[15:0];
  endfunction

  int csum_passed[DUT_COUNT];

  function automatic nwl_ctx_t model_step(input nwl_ctx_t ctx, input int dut);
    nwl_uc_word_t                         word;
    int                                   step;
    int                                   bank;
    int                                   kind;
    int                                   region_off;
    logic         [            7:0]       region       [REGION_BYTES];
    bit                                   avail        [REGION_BYTES];
    logic         [FIELD_COUNT-1:0][31:0] field;
    logic         [ PIPE_COUNT-1:0][31:0] pipe;
    logic         [           31:0]       select_value;
    logic         [           31:0]       size;
    bit                                   touch;
    bit                                   csum_touch;
    bit                                   csum_ok;
    int                                   reach;
    bit                                   hit;
    int                                   action;
    int                                   next_index;
    longint                               end_offset;
    nwl_ctx_t                             result;

    if (ctx.state != ST_ACTIVE) begin
      return ctx;
    end
    step   = dut_step(dut);
    bank   = int'(ctx.epoch[0]);
    word   = uc_image[dut][bank][ctx.index];
    result = ctx;
    kind   = EXC_NONE;

    if (uc_uncorrectable[dut][bank][model_engine][ctx.index]) begin
      kind = EXC_ECC;
    end else if (!word.ctrl.valid) begin
      kind = EXC_UNKNOWN;
    end else begin
      // Region
      region_off = int'(word.ctrl.region_off);
      for (int j = 0; j < REGION_BYTES; j++) begin
        longint position;
        position  = longint'(ctx.offset) + region_off + j;
        avail[j]  = position < longint'(ctx.win_len);
        region[j] = avail[j] ? ctx.window[8*position+:8] : 8'd0;
      end

      // Fields
      touch = 0;
      reach = 0;
      for (int k = 0; k < FIELD_COUNT; k++) begin
        int bit_off;
        int width;
        field[k] = '0;
        if (word.stride != 0 && k == int'(word.stride_field)) begin
          // Strided field: bit i is region bit b + 8Si, no touch and no reach
          if (word.ext[k].en) begin
            bit_off = int'(word.ext[k].bit_off);
            width   = int'(word.ext[k].width_m1) + 1;
            for (int i = 0; i < width; i++) begin
              int position;
              position = bit_off + 8 * (1 << int'(word.stride)) * i;
              if (position < REGION_BITS) begin
                field[k][i] = region[position/8][7-(position%8)];
              end
            end
          end
        end else if (word.ext[k].en) begin
          bit_off = int'(word.ext[k].bit_off);
          width   = int'(word.ext[k].width_m1) + 1;
          for (int i = 0; i < width; i++) begin
            int position;
            position = bit_off + i;
            field[k] = field[k] << 1;
            if (position < REGION_BITS) begin
              field[k][0] = region[position/8][7-(position%8)];
            end
          end
          for (int j = bit_off / 8; j <= (bit_off + width - 1) / 8 && j < REGION_BYTES; j++) begin
            if (!avail[j]) begin
              touch = 1;
            end
          end
          if (!word.ext[k].look && (region_off + (bit_off + width + 7) / 8 > reach)) begin
            reach = region_off + (bit_off + width + 7) / 8;
          end
        end
      end

      // Copies
      for (int w = 0; w < KW_COUNT; w++) begin
        if (word.kw[w].en && word.kw[w].copy) begin
          int count;
          count = int'(word.kw[w].count_m1) + 1;
          for (int i = 0; i < count; i++) begin
            if ((int'(word.kw[w].src) + i < REGION_BYTES) && !avail[int'(word.kw[w].src)+i]) begin
              touch = 1;
            end
          end
          if (region_off + int'(word.kw[w].src) + count > reach) begin
            reach = region_off + int'(word.kw[w].src) + count;
          end
        end
      end

      // Pipelines, select and size
      for (int p = 0; p < PIPE_COUNT; p++) begin
        logic [31:0] acc;
        acc = model_operand(int'(word.pipe[p].opnd[0]), field, word, ctx);
        for (int o = 0; o < OP_COUNT; o++) begin
          acc = model_op(
              int'(word.pipe[p].op[o]),
              acc,
              model_operand(
                  int'(word.pipe[p].opnd[o+1]), field, word, ctx)
          );
        end
        pipe[p] = acc;
      end
      select_value = model_choose(int'(word.ctrl.sel_src), pipe, 32'(word.consts[0]));
      size         = model_choose(int'(word.ctrl.size_src), pipe, 32'(word.consts[1]));

      // Checksum over region bytes 0 to size - 1
      csum_touch   = 0;
      csum_ok      = 0;
      if (word.ctrl.csum_en) begin
        for (longint j = 0; (j < longint'(size)) && (j < REGION_BYTES); j++) begin
          if (!avail[j]) begin
            csum_touch = 1;
          end
        end
        csum_ok = (size <= REGION_BYTES) && (model_csum(region, int'(size)) == 16'hFFFF);
      end

      // Transition
      hit        = 0;
      action     = 0;
      next_index = 0;
      for (int e = TC_ENTRIES - 1; e >= 0; e--) begin
        nwl_tc_entry_t entry;
        logic [TC_KEY_BITS-1:0] key;
        entry = tc_image[dut][bank][e];
        key   = {word.ctrl.hdr_type, select_value};
        if (entry.valid && (((key ^ entry.value) & entry.mask) == '0)) begin
          hit        = 1;
          action     = int'(entry.action);
          next_index = int'(entry.next_index);
        end
      end

      // Exceptions in priority order
      end_offset = longint'(ctx.offset) + longint'(size);
      if (!ctx.long_pkt && (touch || csum_touch || end_offset > longint'(ctx.win_len))) begin
        kind = EXC_TRUNCATED;
      end else if (ctx.long_pkt && (ctx.offset > 127 || touch || csum_touch)) begin
        kind = EXC_WINDOW;
      end else if (!hit || (action != ACT_CONTINUE && action != ACT_DONE)) begin
        kind = EXC_UNKNOWN;
      end else if (longint'(size) < longint'(reach)) begin
        kind = EXC_MALFORMED;
      end else if (size == 0 && action == ACT_CONTINUE) begin
        kind = EXC_NO_PROGRESS;
      end else if (word.ctrl.csum_en && !csum_ok) begin
        kind = EXC_CHECKSUM;
      end else if (action == ACT_CONTINUE && step == LAST_STEP) begin
        kind = EXC_DEPTH;
      end
    end

    if (kind != EXC_NONE) begin
      result.state        = ST_EXCEPT;
      result.exc.kind     = 4'(kind);
      result.exc.step     = STEP_BITS'(step);
      result.exc.hdr_type = (word.ctrl.valid && kind != EXC_ECC) ? word.ctrl.hdr_type : 8'd0;
      result.exc.offset   = (ctx.offset > 255) ? 8'd255 : ctx.offset[7:0];
      return result;
    end

    // Key writes in order
    for (int w = 0; w < KW_COUNT; w++) begin
      if (word.kw[w].en) begin
        int key_off;
        key_off = int'(word.kw[w].key_off);
        if (word.kw[w].copy) begin
          for (int i = 0; i <= int'(word.kw[w].count_m1); i++) begin
            int src;
            src = int'(word.kw[w].src) + i;
            if (key_off + i < KEY_BYTES) begin
              result.key[8*(key_off+i)+:8] = (src < REGION_BYTES) ? region[src] : 8'd0;
            end
          end
        end else begin
          logic [31:0] value;
          int count;
          count = int'(word.kw[w].count_m1[1:0]) + 1;
          case (int'(word.kw[w].src[3:0]))
            0, 1, 2, 3, 4, 5, 6, 7: value = field[word.kw[w].src[2:0]];
            8, 9, 10: value = pipe[int'(word.kw[w].src[3:0])-8];
            11: value = 32'(word.consts[0]);
            12: value = 32'(word.consts[1]);
            13: value = 32'(word.consts[2]);
            14: value = {word.consts[1], word.consts[0]};
            default: value = 32'd0;
          endcase
          for (int i = 0; i < count; i++) begin
            if (key_off + i < KEY_BYTES) begin
              result.key[8*(key_off+i)+:8] = value[8*(count-1-i)+:8];
            end
          end
        end
      end
    end

    if (word.ctrl.csum_en) begin
      csum_passed[dut]++;
    end
    if (word.ctrl.map_en) begin
      result.map[ctx.map_count] = {word.ctrl.hdr_type, ctx.offset[7:0]};
      result.map_count          = ctx.map_count + 1;
    end
    result.offset = (end_offset > 65535) ? 16'hFFFF : 16'(end_offset);
    if (action == ACT_CONTINUE) begin
      result.index = UC_INDEX_BITS'(next_index);
    end else begin
      result.state = ST_DONE;
    end
    return result;
  endfunction

  // ===========================================================================
  // Contexts and packets
  // ===========================================================================
  function automatic nwl_ctx_t ctx_new(input int index, input int offset, input int win_len,
                                       input bit long_pkt);
    nwl_ctx_t ctx;
    ctx          = '0;
    ctx.seq      = $urandom;
    ctx.port     = PORT_BITS'($urandom);
    ctx.gap      = GAP_BITS'($urandom_range(0, 3));
    ctx.state    = ST_ACTIVE;
    ctx.index    = UC_INDEX_BITS'(index);
    ctx.offset   = OFFSET_BITS'(offset);
    ctx.win_len  = WIN_LEN_BITS'(win_len);
    ctx.long_pkt = long_pkt;
    return ctx;
  endfunction

  // Byte strings are written as hex text, first byte first
  function automatic logic [7:0] hex_byte(input string text, input int index);
    logic [7:0] value;
    void'($sscanf(text.substr(2 * index, 2 * index + 1), "%h", value));
    return value;
  endfunction

  function automatic nwl_ctx_t put_hex(input nwl_ctx_t ctx, input int position, input string text);
    for (int i = 0; i < text.len() / 2; i++) begin
      if (position + i < WIN_BYTES) begin
        ctx.window[8*(position+i)+:8] = hex_byte(text, i);
      end
    end
    return ctx;
  endfunction

  // Bytes past the packet end read as zero in a real window
  function automatic nwl_ctx_t trim(input nwl_ctx_t ctx);
    for (int i = int'(ctx.win_len); i < WIN_BYTES; i++) begin
      ctx.window[8*i+:8] = 8'd0;
    end
    return ctx;
  endfunction

  function automatic nwl_ctx_t fill_window(input nwl_ctx_t ctx);
    for (int i = 0; i < WIN_BYTES; i++) begin
      ctx.window[8*i+:8] = 8'(i * 7 + 3);
    end
    return ctx;
  endfunction

  function automatic nwl_ctx_t put_ethernet(input nwl_ctx_t ctx, input int position,
                                            input int ether_type);
    return put_hex(ctx, position, $sformatf("00112233445566778899aabb%04x", ether_type));
  endfunction

  function automatic nwl_ctx_t put_ipv4(input nwl_ctx_t ctx, input int position, input int ihl,
                                        input int protocol);
    return put_hex(ctx, position,
                   $sformatf("4%1x0000541234400040%02xabcdc0a80101c0a80102", ihl, protocol));
  endfunction

  function automatic nwl_ctx_t set_key(input nwl_ctx_t ctx, input int first, input string text);
    for (int i = 0; i < text.len() / 2; i++) begin
      ctx.key[8*(first+i)+:8] = hex_byte(text, i);
    end
    return ctx;
  endfunction

  function automatic nwl_ctx_t set_exc(input nwl_ctx_t ctx, input nwl_exc_kind_e kind,
                                       input int step, input int hdr_type, input int offset);
    ctx.state        = ST_EXCEPT;
    ctx.exc.kind     = kind;
    ctx.exc.step     = STEP_BITS'(step);
    ctx.exc.hdr_type = TYPE_BITS'(hdr_type);
    ctx.exc.offset   = MAP_OFF_BITS'(offset);
    return ctx;
  endfunction

  function automatic nwl_ctx_t set_map(input nwl_ctx_t ctx, input int hdr_type, input int offset);
    ctx.map[ctx.map_count] = {TYPE_BITS'(hdr_type), MAP_OFF_BITS'(offset)};
    ctx.map_count          = ctx.map_count + 1;
    return ctx;
  endfunction

  // IPv4 step of a put_ipv4 header carrying TCP, which ends the parse
  function automatic nwl_ctx_t ipv4_tcp_done(input nwl_ctx_t ctx);
    nwl_ctx_t hand;
    hand = set_key(ctx, 16, "c0a80101c0a80102060014");
    hand = set_key(hand, 60, "0002000f");
    hand = set_map(hand, 8'h04, 14);
    hand.offset = 34;
    hand.state = ST_DONE;
    return hand;
  endfunction

  // ===========================================================================
  // Stimulus queues and scoreboard
  // ===========================================================================
  typedef struct {
    nwl_ctx_t ctx;
    nwl_ctx_t expected;
    bit       has_hand;
    nwl_ctx_t hand;
    string    name;
  } case_t;

  typedef struct {
    nwl_ctx_t expected;
    bit       active;
    int       due;
    string    name;
  } pending_t;

  case_t    stimulus      [DUT_COUNT] [ENGINE_COUNT] [$];
  pending_t pending       [DUT_COUNT] [ENGINE_COUNT] [$];
  int       outcome       [DUT_COUNT] [          16];
  int       done_count    [DUT_COUNT];
  int       continue_count[DUT_COUNT];
  bit       gaps_on = 0;

  // Model and hand values must agree before the case is used
  task automatic add_case(input int dut, input int engine, input nwl_ctx_t ctx, input bit has_hand,
                          input nwl_ctx_t hand, input string name);
    case_t item;
    item.ctx      = ctx;
    model_engine  = engine;
    item.expected = model_step(ctx, dut);
    item.has_hand = has_hand;
    item.hand     = hand;
    item.name     = name;
    if (has_hand) begin
      checks++;
      if (item.expected !== hand) begin
        fail($sformatf("%s: model and hand expectation differ", name));
        report_diff(item.expected, hand);
      end
    end
    stimulus[dut][engine].push_back(item);
  endtask

  function automatic void report_diff(input nwl_ctx_t got, input nwl_ctx_t expected);
    if (got.state !== expected.state)
      $display("  state %0d expected %0d", got.state, expected.state);
    if (got.exc !== expected.exc) begin
      $display("  exc %0d/%0d/%h/%0d expected %0d/%0d/%h/%0d", got.exc.kind, got.exc.step,
               got.exc.hdr_type, got.exc.offset, expected.exc.kind, expected.exc.step,
               expected.exc.hdr_type, expected.exc.offset);
    end
    if (got.offset !== expected.offset)
      $display("  offset %0d expected %0d", got.offset, expected.offset);
    if (got.index !== expected.index)
      $display("  index %0d expected %0d", got.index, expected.index);
    if (got.map_count !== expected.map_count) begin
      $display("  map_count %0d expected %0d", got.map_count, expected.map_count);
    end
    if (got.map !== expected.map) $display("  map %h expected %h", got.map, expected.map);
    for (int i = 0; i < KEY_BYTES; i++) begin
      if (got.key[8*i+:8] !== expected.key[8*i+:8]) begin
        $display("  key byte %0d: %h expected %h", i, got.key[8*i+:8], expected.key[8*i+:8]);
      end
    end
    if (got.window !== expected.window) $display("  window differs");
    if ((got.win_len !== expected.win_len) || (got.long_pkt !== expected.long_pkt)
        || (got.seq !== expected.seq) || (got.port !== expected.port)
        || (got.epoch !== expected.epoch) || (got.gap !== expected.gap)) begin
      $display("  stamps differ");
    end
  endfunction

  // Driver: one context per engine per cycle, with optional idle cycles
  always @(posedge clk) begin
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        ctx_valid_in[dut][engine] <= 1'b0;
        ctx_in[dut][engine]       <= nwl_ctx_t'({$bits(nwl_ctx_t) / 32 + 1{$urandom}});
        if (rst_n && (stimulus[dut][engine].size() != 0) && !(gaps_on && ($urandom_range(
                0, 7
            ) == 0))) begin
          case_t    item;
          pending_t slot;
          item = stimulus[dut][engine].pop_front();
          ctx_valid_in[dut][engine] <= 1'b1;
          ctx_in[dut][engine]       <= item.ctx;
          slot.expected = item.has_hand ? item.hand : item.expected;
          slot.active   = (item.ctx.state == ST_ACTIVE);
          slot.due      = cycle + 1 + STEP_CYCLES;
          slot.name     = item.name;
          pending[dut][engine].push_back(slot);
        end
      end
    end
  end

  // Monitor: every output exactly STEP_CYCLES after its input
  always @(posedge clk) begin
    if (rst_n) begin
      for (int dut = 0; dut < DUT_COUNT; dut++) begin
        for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
          bit due_now;
          due_now = (pending[dut][engine].size() != 0) && (pending[dut][engine][0].due == cycle);
          if (ctx_valid_out[dut][engine] !== due_now) begin
            fail($sformatf(
                 "dut %0d engine %0d cycle %0d: valid %b, expected %b",
                 dut,
                 engine,
                 cycle,
                 ctx_valid_out[dut][engine],
                 due_now
                 ));
          end
          if (due_now) begin
            pending_t slot;
            slot = pending[dut][engine].pop_front();
            checks++;
            if (slot.active) begin
              outcome[dut][slot.expected.exc.kind]++;
              if (slot.expected.state == ST_DONE) done_count[dut]++;
              if (slot.expected.state == ST_ACTIVE) continue_count[dut]++;
            end
            if (ctx_out[dut][engine] !== slot.expected) begin
              fail($sformatf("dut %0d engine %0d case %s: context differs", dut, engine, slot.name
                   ));
              if (errors <= 20) report_diff(ctx_out[dut][engine], slot.expected);
            end
          end
        end
      end
    end
  end

  task automatic wait_idle();
    int limit;
    limit = cycle + TIMEOUT;
    while (cycle < limit) begin
      bit busy;
      busy = 0;
      for (int dut = 0; dut < DUT_COUNT; dut++) begin
        for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
          if ((stimulus[dut][engine].size() != 0) || (pending[dut][engine].size() != 0)) begin
            busy = 1;
          end
        end
      end
      if (!busy) begin
        return;
      end
      @(posedge clk);
    end
    fail("time-out waiting for the pipelines to drain");
  endtask

  // ===========================================================================
  // Directed program, step 0 tables
  // ===========================================================================
  localparam int UC_ETH = 0;
  localparam int UC_IPV4 = 1;
  localparam int UC_ZERO = 2;
  localparam int UC_COPY = 3;
  localparam int UC_LOOK = 4;
  localparam int UC_NO_LOOK = 5;
  localparam int UC_REJECT = 6;
  localparam int UC_ILLEGAL = 7;
  localparam int UC_KEY = 8;
  localparam int UC_SAT = 9;
  localparam int UC_META = 10;
  localparam int UC_EMPTY = 11;
  localparam int UC_IPV4_CSUM = 12;
  localparam int UC_CSUM_OFF = 13;
  localparam int UC_CSUM_BIG = 14;
  localparam int UC_INVALID = 15;
  localparam int UC_STACK = 1;

  function automatic void load_directed();
    nwl_uc_word_t word;
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        for (int index = 0; index < UC_DEPTH; index++) begin
          write_uc(dut, bank, index, '0);
        end
        for (int index = 0; index < TC_ENTRIES; index++) begin
          write_tc(dut, bank, index, '0);
        end
      end
    end

    // Ethernet: EtherType select, both MACs and the EtherType keyed
    word = uc_new(8'h01, 0, 1, RES_P0, RES_CONST);
    word = uc_field(word, 0, 96, 16, 0);
    word = uc_pipe(word, 0, OPND_F0, OP_PASS, OPND_ZERO, OP_PASS, OPND_ZERO);
    word = uc_const(word, 0, 14, 0);
    word = uc_kw(word, 0, 1, 0, 0, 12);
    word = uc_kw(word, 1, 0, KV_F0, 12, 2);
    write_uc(0, 0, UC_ETH, word);

    // IPv4: size IHL * 4, select protocol
    word = uc_new(8'h04, 0, 1, RES_P1, RES_P0);
    word = uc_field(word, 0, 0, 8, 0);
    word = uc_field(word, 1, 72, 8, 0);
    word = uc_field(word, 2, 96, 32, 0);
    word = uc_field(word, 3, 128, 32, 0);
    word = uc_field(word, 4, 16, 16, 0);
    word = uc_pipe(word, 0, OPND_F0, OP_AND, OPND_C0, OP_SHL, OPND_C1);
    word = uc_pipe(word, 1, OPND_F1, OP_PASS, OPND_ZERO, OP_PASS, OPND_ZERO);
    word = uc_const(word, 16'h000f, 2, 0);
    word = uc_kw(word, 0, 1, 12, 16, 8);
    word = uc_kw(word, 1, 0, KV_F1, 24, 1);
    word = uc_kw(word, 2, 0, KV_P0, 25, 2);
    word = uc_kw(word, 3, 0, KV_C01, 60, 4);
    write_uc(0, 0, UC_IPV4, word);

    // Same with the header checksum
    word.ctrl.csum_en = 1'b1;
    write_uc(0, 0, UC_IPV4_CSUM, word);

    // Checksum over region bytes 0 to 7 from region byte 4, past the header end
    word = uc_new(8'h0c, 4, 0, RES_CONST, RES_CONST);
    word.ctrl.csum_en = 1'b1;
    word = uc_const(word, 0, 8, 0);
    write_uc(0, 0, UC_CSUM_OFF, word);

    // Checksum of a 70-byte header, above the region
    word = uc_new(8'h0d, 0, 0, RES_CONST, RES_CONST);
    word.ctrl.csum_en = 1'b1;
    word = uc_const(word, 0, 70, 0);
    write_uc(0, 0, UC_CSUM_BIG, word);

    // Zero size with a constant select
    word = uc_new(8'h02, 0, 0, RES_CONST, RES_CONST);
    word = uc_const(word, 16'h0055, 0, 0);
    write_uc(0, 0, UC_ZERO, word);

    // Region copy only
    word = uc_new(8'h03, 0, 0, RES_CONST, RES_CONST);
    word = uc_const(word, 0, 16, 0);
    word = uc_kw(word, 0, 1, 0, 32, 16);
    write_uc(0, 0, UC_COPY, word);

    // MPLS label, nibble after the label as look-ahead
    word = uc_new(8'h88, 0, 0, RES_P0, RES_CONST);
    word = uc_field(word, 0, 0, 20, 0);
    word = uc_field(word, 1, 23, 1, 0);
    word = uc_field(word, 2, 32, 4, 1);
    word = uc_pipe(word, 0, OPND_F2, OP_PASS, OPND_ZERO, OP_PASS, OPND_ZERO);
    word = uc_const(word, 0, 4, 0);
    write_uc(0, 0, UC_LOOK, word);

    word.ctrl.hdr_type = 8'h89;
    word.ext[2].look   = 1'b0;
    write_uc(0, 0, UC_NO_LOOK, word);

    word = uc_new(8'h06, 0, 0, RES_CONST, RES_CONST);
    word = uc_const(word, 16'h0077, 8, 0);
    write_uc(0, 0, UC_REJECT, word);

    word = uc_new(8'h07, 0, 0, RES_CONST, RES_CONST);
    word = uc_const(word, 16'h0078, 8, 0);
    write_uc(0, 0, UC_ILLEGAL, word);

    // Overlapping key writes, a copy ending at region byte 63, a write past key byte 63
    word = uc_new(8'h08, 0, 1, RES_CONST, RES_CONST);
    word = uc_field(word, 0, 400, 32, 0);
    word = uc_pipe(word, 0, OPND_F0, OP_XOR, OPND_C2, OP_PASS, OPND_ZERO);
    word = uc_const(word, 16'h1234, 68, 16'h00ff);
    word = uc_kw(word, 0, 0, KV_C01, 10, 4);
    word = uc_kw(word, 1, 0, KV_C0, 11, 2);
    word = uc_kw(word, 2, 1, 56, 40, 8);
    word = uc_kw(word, 3, 0, KV_P0, 62, 4);
    write_uc(0, 0, UC_KEY, word);

    // Size 0xffffffff saturates the next offset
    word = uc_new(8'h09, 0, 0, RES_CONST, RES_P0);
    word = uc_pipe(word, 0, OPND_C01, OP_PASS, OPND_ZERO, OP_PASS, OPND_ZERO);
    word = uc_const(word, 16'hffff, 16'hffff, 0);
    write_uc(0, 0, UC_SAT, word);

    // Packet metadata operands
    word = uc_new(8'h0a, 0, 0, RES_P2, RES_CONST);
    word = uc_pipe(word, 0, OPND_OFFSET, OP_ADD, OPND_WINLEN, OP_PASS, OPND_ZERO);
    word = uc_pipe(word, 1, OPND_PORT, OP_PASS, OPND_ZERO, OP_PASS, OPND_ZERO);
    word = uc_pipe(word, 2, OPND_ZERO, OP_PASS, OPND_ZERO, OP_PASS, OPND_ZERO);
    word = uc_const(word, 0, 2, 0);
    word = uc_kw(word, 0, 0, KV_P0, 0, 4);
    word = uc_kw(word, 1, 0, KV_P1, 4, 1);
    write_uc(0, 0, UC_META, word);

    word = uc_new(8'h0b, 0, 0, RES_CONST, RES_CONST);
    write_uc(0, 0, UC_EMPTY, word);

    // Bank 1 differs from bank 0
    word = uc_new(8'h21, 0, 0, RES_CONST, RES_CONST);
    word = uc_const(word, 0, 6, 0);
    write_uc(0, 1, UC_ETH, word);
    write_tc(0, 1, 0, tc_new(8'h21, 0, 0, ACT_DONE, 0));

    // Label stack in bank 1: the S bits of labels 1 to 15 strided as F0,
    // size 4 x (CTZ((F0 | 1 << 14) | F3) + 1), F0 keyed, select the first S bit
    word = uc_new(8'h12, 0, 1, RES_P1, RES_P0);
    word = uc_field(word, 0, 55, 15, 0);
    word = uc_field(word, 3, 23, 1, 0);
    word.stride = 2'(STRIDE_FOUR);
    word.stride_field = 3'd0;
    word.pipe[0].opnd = {OPND_C2, OPND_C1, OPND_F3, OPND_C0, OPND_F0};
    word.pipe[0].op = {OP_ADD, OP_SHL, OP_CTZ, OP_OR};
    word = uc_pipe(word, 1, OPND_F3, OP_PASS, OPND_ZERO, OP_PASS, OPND_ZERO);
    word = uc_const(word, 16'h4000, 2, 4);
    word = uc_kw(word, 0, 0, KV_F0, 0, 4);
    write_uc(0, 1, UC_STACK, word);
    write_tc(0, 1, 1, tc_new(8'h12, 0, '1, ACT_CONTINUE, UC_STACK));
    write_tc(0, 1, 2, tc_new(8'h12, 1, '1, ACT_DONE, 0));

    // Transition entries, entry 16 is hidden behind entry 0
    write_tc(0, 0, 0, tc_new(8'h01, 16'h0800, '1, ACT_CONTINUE, UC_IPV4));
    write_tc(0, 0, 1, tc_new(8'h01, 16'h86dd, '1, ACT_CONTINUE, 2));
    write_tc(0, 0, 2, tc_new(8'h01, 16'h0806, '1, ACT_DONE, 0));
    write_tc(0, 0, 3, tc_new(8'h04, 6, '1, ACT_DONE, 0));
    write_tc(0, 0, 4, tc_new(8'h04, 17, '1, ACT_CONTINUE, 3));
    write_tc(0, 0, 5, tc_new(8'h04, 0, 0, ACT_REJECT, 0));
    write_tc(0, 0, 6, tc_new(8'h02, 16'h0055, '1, ACT_CONTINUE, 7));
    write_tc(0, 0, 7, tc_new(8'h03, 0, '1, ACT_DONE, 0));
    write_tc(0, 0, 8, tc_new(8'h88, 4, '1, ACT_CONTINUE, UC_IPV4));
    write_tc(0, 0, 9, tc_new(8'h89, 4, 32'hf, ACT_CONTINUE, UC_IPV4));
    write_tc(0, 0, 10, tc_new(8'h06, 16'h0077, '1, ACT_REJECT, 0));
    write_tc(0, 0, 11, tc_new(8'h07, 16'h0078, '1, nwl_action_e'(2'd3), 0));
    write_tc(0, 0, 12, tc_new(8'h08, 0, 0, ACT_DONE, 0));
    write_tc(0, 0, 13, tc_new(8'h09, 0, 0, ACT_DONE, 0));
    write_tc(0, 0, 14, tc_new(8'h0a, 0, 0, ACT_DONE, 0));
    write_tc(0, 0, 15, tc_new(8'h0b, 0, 0, ACT_DONE, 0));
    write_tc(0, 0, 16, tc_new(8'h01, 16'h0800, '1, ACT_DONE, 0));
    // Not valid, though it would match every key
    write_tc(0, 0, 17,
             '{mask: '0, value: '0, next_index: 4'd9, action: ACT_DONE, valid: 1'b0});
    write_tc(0, 0, 18, tc_new(8'h0c, 0, 0, ACT_DONE, 0));
    write_tc(0, 0, 19, tc_new(8'h0d, 0, 0, ACT_DONE, 0));

    // Last step: a CONTINUE raises DEPTH, a DONE records the map
    word = uc_new(8'h31, 0, 0, RES_CONST, RES_CONST);
    word = uc_const(word, 1, 8, 0);
    write_uc(1, 0, 0, word);
    word = uc_new(8'h32, 0, 1, RES_CONST, RES_CONST);
    word = uc_const(word, 2, 8, 0);
    write_uc(1, 0, 1, word);
    write_tc(1, 0, 0, tc_new(8'h31, 1, '1, ACT_CONTINUE, 0));
    write_tc(1, 0, 1, tc_new(8'h32, 2, '1, ACT_DONE, 0));

    // Last step with the checksum: size 0 on DONE and CONTINUE, size 2 on CONTINUE
    word = uc_new(8'h33, 0, 0, RES_CONST, RES_CONST);
    word.ctrl.csum_en = 1'b1;
    word = uc_const(word, 3, 0, 0);
    write_uc(1, 0, 2, word);
    word = uc_new(8'h34, 0, 0, RES_CONST, RES_CONST);
    word.ctrl.csum_en = 1'b1;
    word = uc_const(word, 4, 0, 0);
    write_uc(1, 0, 3, word);
    word = uc_new(8'h35, 0, 0, RES_CONST, RES_CONST);
    word.ctrl.csum_en = 1'b1;
    word = uc_const(word, 5, 2, 0);
    write_uc(1, 0, 4, word);
    write_tc(1, 0, 2, tc_new(8'h33, 3, '1, ACT_DONE, 0));
    write_tc(1, 0, 3, tc_new(8'h34, 4, '1, ACT_CONTINUE, 0));
    write_tc(1, 0, 4, tc_new(8'h35, 5, '1, ACT_CONTINUE, 0));
  endfunction

  function automatic void check_read_back();
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        for (int index = 0; index < UC_DEPTH; index++) begin
          read_back(TBL_UCODE, dut, bank, index);
        end
        for (int index = 0; index < TC_ENTRIES; index++) begin
          read_back(TBL_TCAM, dut, bank, index);
        end
      end
    end
  endfunction

  // ===========================================================================
  // Directed cases, expectations worked out by hand
  // ===========================================================================
  int directed_engine = 0;

  task automatic directed(input int dut, input nwl_ctx_t ctx, input nwl_ctx_t hand,
                          input string name);
    add_case(dut, directed_engine, ctx, 1, hand, name);
    directed_engine = 1 - directed_engine;
  endtask

  task automatic add_directed();
    nwl_ctx_t ctx;
    nwl_ctx_t hand;

    // Ethernet to IPv4
    ctx = ctx_new(UC_ETH, 0, 98, 0);
    ctx = put_ethernet(ctx, 0, 16'h0800);
    ctx = put_ipv4(ctx, 14, 5, 6);
    ctx = trim(ctx);
    hand = ctx;
    hand = set_key(hand, 0, "00112233445566778899aabb0800");
    hand = set_map(hand, 8'h01, 0);
    hand.offset = 14;
    hand.index = UC_IPV4;
    directed(0, ctx, hand, "ethernet");

    // IPv4 after the Ethernet step, TCP ends the parse
    ctx = hand;
    ctx.map_count = 0;
    ctx.map = '0;
    hand = ipv4_tcp_done(ctx);
    directed(0, ctx, hand, "ipv4 tcp");

    // Protocol 1 hits the REJECT entry
    ctx  = ctx_new(UC_IPV4, 14, 98, 0);
    ctx  = put_ipv4(ctx, 14, 5, 1);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_UNKNOWN, 0, 8'h04, 14);
    directed(0, ctx, hand, "ipv4 reject");

    // Unknown EtherType
    ctx  = ctx_new(UC_ETH, 0, 64, 0);
    ctx  = put_ethernet(ctx, 0, 16'h1234);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_UNKNOWN, 0, 8'h01, 0);
    directed(0, ctx, hand, "unknown ethertype");

    // EtherType past winlen, short packet: truncation ahead of the miss
    ctx  = ctx_new(UC_ETH, 0, 13, 0);
    ctx  = put_ethernet(ctx, 0, 16'h1234);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_TRUNCATED, 0, 8'h01, 0);
    directed(0, ctx, hand, "field past winlen short");

    // Fields past byte 127 of a long packet
    ctx  = ctx_new(UC_IPV4, 120, 128, 1);
    ctx  = fill_window(ctx);
    ctx  = put_ipv4(ctx, 120, 5, 6);
    hand = set_exc(ctx, EXC_WINDOW, 0, 8'h04, 120);
    directed(0, ctx, hand, "field past window long");

    // Header end past winlen, fields inside
    ctx  = ctx_new(UC_IPV4, 14, 40, 0);
    ctx  = put_ipv4(ctx, 14, 15, 6);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_TRUNCATED, 0, 8'h04, 14);
    directed(0, ctx, hand, "size past winlen");

    // Same header in a long packet runs past byte 127 without an exception
    ctx = ctx_new(UC_IPV4, 100, 128, 1);
    ctx = fill_window(ctx);
    ctx = put_ipv4(ctx, 100, 15, 6);
    hand = ctx;
    hand = set_key(hand, 16, "c0a80101c0a8010206003c");
    hand = set_key(hand, 60, "0002000f");
    hand = set_map(hand, 8'h04, 100);
    hand.offset = 160;
    hand.state = ST_DONE;
    directed(0, ctx, hand, "long header past window");

    // IHL 4 gives a size below the reach of 20
    ctx  = ctx_new(UC_IPV4, 14, 98, 0);
    ctx  = put_ipv4(ctx, 14, 4, 6);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_MALFORMED, 0, 8'h04, 14);
    directed(0, ctx, hand, "size below reach");

    // Size 0 with CONTINUE
    ctx  = ctx_new(UC_ZERO, 20, 64, 0);
    ctx  = fill_window(ctx);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_NO_PROGRESS, 0, 8'h02, 20);
    directed(0, ctx, hand, "size 0 continue");

    // Size 0 with DONE is allowed
    ctx = ctx_new(UC_EMPTY, 20, 64, 0);
    hand = ctx;
    hand.state = ST_DONE;
    directed(0, ctx, hand, "size 0 done");

    // Region copy inside the packet
    ctx  = ctx_new(UC_COPY, 20, 60, 0);
    ctx  = fill_window(ctx);
    ctx  = trim(ctx);
    hand = ctx;
    for (int i = 0; i < 16; i++) begin
      hand.key[8*(32+i)+:8] = 8'((20 + i) * 7 + 3);
    end
    hand.offset = 36;
    hand.state  = ST_DONE;
    directed(0, ctx, hand, "copy inside");

    // Region copy past winlen, short and long
    ctx  = ctx_new(UC_COPY, 50, 60, 0);
    ctx  = fill_window(ctx);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_TRUNCATED, 0, 8'h03, 50);
    directed(0, ctx, hand, "copy past winlen");

    ctx  = ctx_new(UC_COPY, 120, 128, 1);
    ctx  = fill_window(ctx);
    hand = set_exc(ctx, EXC_WINDOW, 0, 8'h03, 120);
    directed(0, ctx, hand, "copy past window");

    // Look-ahead nibble past the size of 4
    ctx = ctx_new(UC_LOOK, 14, 90, 0);
    ctx = put_hex(ctx, 14, "000101404500");
    ctx = trim(ctx);
    hand = ctx;
    hand.offset = 18;
    hand.index = UC_IPV4;
    directed(0, ctx, hand, "look-ahead past size");

    ctx.index = UC_NO_LOOK;
    hand = set_exc(ctx, EXC_MALFORMED, 0, 8'h89, 14);
    directed(0, ctx, hand, "same field without look");

    // Look-ahead field still truncates
    ctx  = ctx_new(UC_LOOK, 14, 18, 0);
    ctx  = put_hex(ctx, 14, "00010140");
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_TRUNCATED, 0, 8'h88, 14);
    directed(0, ctx, hand, "look-ahead past winlen");

    // REJECT and the illegal action
    ctx  = ctx_new(UC_REJECT, 3, 64, 0);
    hand = set_exc(ctx, EXC_UNKNOWN, 0, 8'h06, 3);
    directed(0, ctx, hand, "reject");

    ctx  = ctx_new(UC_ILLEGAL, 3, 64, 0);
    hand = set_exc(ctx, EXC_UNKNOWN, 0, 8'h07, 3);
    directed(0, ctx, hand, "illegal action");

    // Invalid word, ahead of truncation
    ctx  = ctx_new(UC_INVALID, 90, 64, 0);
    hand = set_exc(ctx, EXC_UNKNOWN, 0, 8'h00, 90);
    directed(0, ctx, hand, "invalid word");

    // Key write order, copy ending at region byte 63, field at bit 400
    ctx = ctx_new(UC_KEY, 0, 128, 1);
    ctx = fill_window(ctx);
    ctx.key = {KEY_BYTES{8'hee}};
    hand = ctx;
    hand = set_key(hand, 10, "00123434");
    for (int i = 0; i < 8; i++) begin
      hand.key[8*(40+i)+:8] = 8'((56 + i) * 7 + 3);
    end
    // Field 0 is window bytes 50 to 53, the result is F0 ^ 0xff
    hand.key[8*62+:8] = 8'(50 * 7 + 3);
    hand.key[8*63+:8] = 8'(51 * 7 + 3);
    hand = set_map(hand, 8'h08, 0);
    hand.offset = 68;
    hand.state = ST_DONE;
    directed(0, ctx, hand, "key write order");

    // Saturated next offset
    ctx = ctx_new(UC_SAT, 10, 128, 1);
    hand = ctx;
    hand.offset = 16'hffff;
    hand.state = ST_DONE;
    directed(0, ctx, hand, "offset saturation");

    // Offset, winlen and port operands
    ctx = ctx_new(UC_META, 7, 90, 0);
    ctx.port = 3'd5;
    hand = ctx;
    hand = set_key(hand, 0, "0000006105");
    hand.offset = 9;
    hand.state = ST_DONE;
    directed(0, ctx, hand, "metadata operands");

    // Header offset above 127
    ctx  = ctx_new(UC_EMPTY, 130, 128, 1);
    hand = set_exc(ctx, EXC_WINDOW, 0, 8'h0b, 130);
    directed(0, ctx, hand, "offset above 127 long");

    ctx  = ctx_new(UC_EMPTY, 300, 128, 1);
    hand = set_exc(ctx, EXC_WINDOW, 0, 8'h0b, 255);
    directed(0, ctx, hand, "record offset saturation");

    ctx  = ctx_new(UC_EMPTY, 130, 100, 0);
    hand = set_exc(ctx, EXC_TRUNCATED, 0, 8'h0b, 130);
    directed(0, ctx, hand, "offset above winlen short");

    // Bank 1 by epoch
    ctx         = ctx_new(UC_ETH, 0, 64, 0);
    ctx.epoch   = 8'h03;
    hand        = ctx;
    hand.offset = 6;
    hand.state  = ST_DONE;
    directed(0, ctx, hand, "bank 1");

    // Label stacks: the bottom at the third label, so two labels are consumed
    ctx       = ctx_new(UC_STACK, 14, 40, 0);
    ctx.epoch = 8'h01;
    ctx       = put_hex(ctx, 14, "000010ff000020ff000031ff45");
    hand      = set_map(ctx, 8'h12, 14);
    hand      = set_key(hand, 0, "00000002");
    hand.offset = 22;
    directed(0, ctx, hand, "label stack, bottom third");

    // The bottom label first, parsed alone
    ctx  = hand;
    ctx.map_count = 0;
    ctx.map = '0;
    hand = set_map(ctx, 8'h12, 22);
    hand = set_key(hand, 0, "00000000");
    hand.offset = 26;
    hand.state = ST_DONE;
    directed(0, ctx, hand, "label stack, bottom first");

    // Sixteen labels above the bottom: fifteen are consumed, CTZ 14
    ctx       = ctx_new(UC_STACK, 0, 100, 0);
    ctx.epoch = 8'h01;
    for (int label = 0; label < 16; label++) begin
      ctx = put_hex(ctx, 4 * label, (label == 15) ? "000011ff" : "000010ff");
    end
    hand        = set_map(ctx, 8'h12, 0);
    hand        = set_key(hand, 0, "00004000");
    hand.offset = 60;
    directed(0, ctx, hand, "label stack, fifteen consumed");

    // Gathered bits of unavailable bytes raise nothing, where F0 as a plain
    // field would touch byte 8 of a short packet or byte 128 of a long one.
    // Nor has the strided field a reach, which would exceed the size of 4.
    ctx       = ctx_new(UC_STACK, 0, 8, 0);
    ctx.epoch = 8'h01;
    ctx       = put_hex(ctx, 0, "000010ff000011ff");
    hand        = set_map(ctx, 8'h12, 0);
    hand        = set_key(hand, 0, "00000001");
    hand.offset = 4;
    directed(0, ctx, hand, "label stack, short packet, S bits past its end");

    ctx       = ctx_new(UC_STACK, 122, 128, 1);
    ctx.epoch = 8'h01;
    ctx       = put_hex(ctx, 122, "000010ff");
    hand        = set_map(ctx, 8'h12, 122);
    hand        = set_key(hand, 0, "00000000");
    hand.offset = 182;
    directed(0, ctx, hand, "label stack, long packet, S bits past byte 127");

    // A short packet that ends inside the stack fails on the size
    ctx       = ctx_new(UC_STACK, 0, 20, 0);
    ctx.epoch = 8'h01;
    ctx       = put_hex(ctx, 0, "000010ff000010ff000010ff000010ff000010ff");
    hand      = set_exc(ctx, EXC_TRUNCATED, 0, 8'h12, 0);
    directed(0, ctx, hand, "label stack, packet ends inside");

    // Pass-through of DONE and EXCEPT
    ctx           = ctx_new(UC_ETH, 0, 64, 0);
    ctx           = put_ethernet(ctx, 0, 16'h0800);
    ctx.state     = ST_DONE;
    ctx.map_count = 4;
    directed(0, ctx, ctx, "done passes");
    ctx = set_exc(ctx, EXC_NO_PROGRAM, 15, 0, 0);
    directed(0, ctx, ctx, "except passes");

    // Header checksum of IPv4, 0xa51c for this header
    ctx = ctx_new(UC_IPV4_CSUM, 14, 98, 0);
    ctx = put_ipv4(ctx, 14, 5, 6);
    ctx = put_hex(ctx, 24, "a51c");
    ctx = trim(ctx);
    hand = ipv4_tcp_done(ctx);
    directed(0, ctx, hand, "checksum pass");

    ctx  = ctx_new(UC_IPV4_CSUM, 14, 98, 0);
    ctx  = put_ipv4(ctx, 14, 5, 6);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_CHECKSUM, 0, 8'h04, 14);
    directed(0, ctx, hand, "checksum wrong");

    ctx  = ctx_new(UC_IPV4_CSUM, 14, 98, 0);
    ctx  = put_ipv4(ctx, 14, 5, 1);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_UNKNOWN, 0, 8'h04, 14);
    directed(0, ctx, hand, "reject ahead of checksum");

    ctx  = ctx_new(UC_IPV4_CSUM, 14, 98, 0);
    ctx  = put_ipv4(ctx, 14, 4, 6);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_MALFORMED, 0, 8'h04, 14);
    directed(0, ctx, hand, "malformed ahead of checksum");

    // Range of window bytes 24 to 31 against a header end of 28
    ctx  = ctx_new(UC_CSUM_OFF, 20, 30, 0);
    ctx  = put_hex(ctx, 24, "ffff0000");
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_TRUNCATED, 0, 8'h0c, 20);
    directed(0, ctx, hand, "checksum range past winlen");

    ctx = ctx_new(UC_CSUM_OFF, 20, 32, 0);
    ctx = put_hex(ctx, 24, "ffff000000000000");
    ctx = trim(ctx);
    hand = ctx;
    hand.offset = 28;
    hand.state = ST_DONE;
    directed(0, ctx, hand, "checksum range in packet");

    ctx  = ctx_new(UC_CSUM_OFF, 20, 32, 0);
    ctx  = put_hex(ctx, 24, "ff00ff0000000000");
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_CHECKSUM, 0, 8'h0c, 20);
    directed(0, ctx, hand, "checksum range wrong");

    ctx  = ctx_new(UC_CSUM_OFF, 118, 128, 1);
    ctx  = put_hex(ctx, 122, "ffff");
    hand = set_exc(ctx, EXC_WINDOW, 0, 8'h0c, 118);
    directed(0, ctx, hand, "checksum range past window");

    // Size 70 is refused, after a range past the window
    ctx  = ctx_new(UC_CSUM_BIG, 0, 128, 1);
    ctx  = put_hex(ctx, 0, "ffff");
    hand = set_exc(ctx, EXC_CHECKSUM, 0, 8'h0d, 0);
    directed(0, ctx, hand, "checksum size above 64");

    ctx  = ctx_new(UC_CSUM_BIG, 0, 100, 0);
    ctx  = put_hex(ctx, 0, "ffff");
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_CHECKSUM, 0, 8'h0d, 0);
    directed(0, ctx, hand, "checksum size above 64 short");

    ctx  = ctx_new(UC_CSUM_BIG, 100, 128, 1);
    ctx  = put_hex(ctx, 100, "ffff");
    hand = set_exc(ctx, EXC_WINDOW, 0, 8'h0d, 100);
    directed(0, ctx, hand, "checksum size above 64 past window");

    // Last step with the checksum
    ctx  = ctx_new(2, 40, 100, 0);
    ctx  = put_hex(ctx, 40, "ffff");
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_CHECKSUM, LAST_STEP, 8'h33, 40);
    directed(1, ctx, hand, "checksum size 0 done");

    ctx.index = 3;
    hand = set_exc(ctx, EXC_NO_PROGRESS, LAST_STEP, 8'h34, 40);
    directed(1, ctx, hand, "no progress ahead of checksum");

    ctx.index = 4;
    hand = set_exc(ctx, EXC_DEPTH, LAST_STEP, 8'h35, 40);
    directed(1, ctx, hand, "checksum pass then depth");

    ctx  = put_hex(ctx, 40, "fffe");
    hand = set_exc(ctx, EXC_CHECKSUM, LAST_STEP, 8'h35, 40);
    directed(1, ctx, hand, "checksum ahead of depth");

    // Last step
    ctx = ctx_new(0, 40, 100, 0);
    ctx.map_count = 5;
    for (int i = 0; i < 5; i++) begin
      ctx.map[i] = {8'(i + 1), 8'(i * 8)};
    end
    hand = set_exc(ctx, EXC_DEPTH, LAST_STEP, 8'h31, 40);
    directed(1, ctx, hand, "depth at last step");

    ctx.index = 1;
    hand = ctx;
    hand = set_map(hand, 8'h32, 40);
    hand.offset = 48;
    hand.state = ST_DONE;
    directed(1, ctx, hand, "done at last step");

    ctx.state = ST_DONE;
    directed(1, ctx, ctx, "done passes last step");
  endtask

  // ===========================================================================
  // Exception rank against WINDOW and TRUNCATED, both steps and both banks
  // ===========================================================================
  localparam int RANK_INVALID = 0;
  localparam int RANK_REJECT = 1;
  localparam int RANK_MISS = 2;
  localparam int RANK_ILLEGAL = 3;
  localparam int RANK_COPY = 4;
  localparam int RANK_CSUM = 5;
  localparam int RANK_WORDS = 6;
  localparam int RANK_TYPE_BASE = 8'h41;

  function automatic void load_rank();
    nwl_uc_word_t word;
    nwl_uc_word_t words[RANK_WORDS];

    // Not valid, though its fields, copy and checksum would reach past the
    // window and its type has a REJECT entry
    word = uc_new(RANK_TYPE_BASE + RANK_INVALID, 0, 1, RES_P0, RES_CONST);
    word = uc_field(word, 0, 0, 32, 0);
    word = uc_field(word, 1, 480, 32, 0);
    word = uc_pipe(word, 0, OPND_F0, OP_PASS, OPND_ZERO, OP_PASS, OPND_ZERO);
    word = uc_kw(word, 0, 1, 48, 0, 16);
    word = uc_const(word, 0, 20, 0);
    word.ctrl.csum_en = 1'b1;
    word.ctrl.valid = 1'b0;
    words[RANK_INVALID] = word;

    // Two-byte select from region byte 0, size 8, then REJECT, no entry or
    // the illegal action
    for (int w = RANK_REJECT; w <= RANK_ILLEGAL; w++) begin
      word = uc_new(RANK_TYPE_BASE + w, 0, 1, RES_P0, RES_CONST);
      word = uc_field(word, 0, 0, 16, 0);
      word = uc_pipe(word, 0, OPND_F0, OP_PASS, OPND_ZERO, OP_PASS, OPND_ZERO);
      word = uc_const(word, 0, 8, 0);
      words[w] = word;
    end

    // Copy of region bytes 0 to 15, size 16, REJECT
    word = uc_new(RANK_TYPE_BASE + RANK_COPY, 0, 0, RES_CONST, RES_CONST);
    word = uc_kw(word, 0, 1, 0, 0, 16);
    word = uc_const(word, 0, 16, 0);
    words[RANK_COPY] = word;

    // Checksum of region bytes 0 to 19, REJECT
    word = uc_new(RANK_TYPE_BASE + RANK_CSUM, 0, 0, RES_CONST, RES_CONST);
    word = uc_const(word, 0, 20, 0);
    word.ctrl.csum_en = 1'b1;
    words[RANK_CSUM] = word;

    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        for (int index = 0; index < UC_DEPTH; index++) begin
          write_uc(dut, bank, index, (index < RANK_WORDS) ? words[index] : '0);
        end
        for (int index = 0; index < TC_ENTRIES; index++) begin
          write_tc(dut, bank, index, '0);
        end
        write_tc(dut, bank, 0, tc_new(RANK_TYPE_BASE + RANK_INVALID, 0, 0, ACT_REJECT, 0));
        write_tc(dut, bank, 1, tc_new(RANK_TYPE_BASE + RANK_REJECT, 0, 0, ACT_REJECT, 0));
        write_tc(dut, bank, 2, tc_new(RANK_TYPE_BASE + RANK_ILLEGAL, 0, 0, nwl_action_e'(2'd3), 0));
        write_tc(dut, bank, 3, tc_new(RANK_TYPE_BASE + RANK_COPY, 0, 0, ACT_REJECT, 0));
        write_tc(dut, bank, 4, tc_new(RANK_TYPE_BASE + RANK_CSUM, 0, 0, ACT_REJECT, 0));
      end
    end
  endfunction

  // Cases are listed first and then run from one loop, every case on both
  // steps and in both banks
  typedef struct {
    int            index;
    int            offset;
    int            win_len;
    bit            long_pkt;
    nwl_exc_kind_e kind;
    string         name;
  } rank_t;

  rank_t rank_list[$];

  function automatic void rank_case(input int index, input int offset, input int win_len,
                                    input bit long_pkt, input nwl_exc_kind_e kind,
                                    input string name);
    rank_t item;
    item.index    = index;
    item.offset   = offset;
    item.win_len  = win_len;
    item.long_pkt = long_pkt;
    item.kind     = kind;
    item.name     = name;
    rank_list.push_back(item);
  endfunction

  function automatic void list_rank();
    // Invalid word ranks above WINDOW and TRUNCATED
    rank_case(RANK_INVALID, 100, 128, 1, EXC_UNKNOWN, "invalid word inside the window");
    rank_case(RANK_INVALID, 120, 128, 1, EXC_UNKNOWN, "invalid word with content past the window");
    rank_case(RANK_INVALID, 127, 128, 1, EXC_UNKNOWN, "invalid word at offset 127");
    rank_case(RANK_INVALID, 128, 128, 1, EXC_UNKNOWN, "invalid word at offset 128");
    rank_case(RANK_INVALID, 200, 128, 1, EXC_UNKNOWN, "invalid word at offset 200");
    rank_case(RANK_INVALID, 300, 128, 1, EXC_UNKNOWN, "invalid word at offset 300");
    rank_case(RANK_INVALID, 59, 60, 0, EXC_UNKNOWN, "invalid word past winlen");

    // REJECT, a miss and the illegal action rank below WINDOW and TRUNCATED
    for (int index = RANK_REJECT; index <= RANK_ILLEGAL; index++) begin
      string what;
      case (index)
        RANK_REJECT: what = "REJECT";
        RANK_MISS: what = "miss";
        default: what = "illegal action";
      endcase
      rank_case(index, 100, 128, 1, EXC_UNKNOWN, {what, " inside the window"});
      rank_case(index, 126, 128, 1, EXC_UNKNOWN, {what, " with the field ending at byte 127"});
      rank_case(index, 127, 128, 1, EXC_WINDOW, {what, " with the field across byte 127"});
      rank_case(index, 128, 128, 1, EXC_WINDOW, {what, " at offset 128"});
      rank_case(index, 200, 128, 1, EXC_WINDOW, {what, " at offset 200"});
      rank_case(index, 300, 128, 1, EXC_WINDOW, {what, " at offset 300"});
      rank_case(index, 52, 60, 0, EXC_UNKNOWN, {what, " with the header ending at winlen"});
      rank_case(index, 53, 60, 0, EXC_TRUNCATED, {what, " with the header end past winlen"});
      rank_case(index, 59, 60, 0, EXC_TRUNCATED, {what, " with the field across winlen"});
    end

    // Copy and checksum range past the window, then REJECT
    rank_case(RANK_COPY, 112, 128, 1, EXC_UNKNOWN, "REJECT with the copy ending at byte 127");
    rank_case(RANK_COPY, 113, 128, 1, EXC_WINDOW, "REJECT with the copy across byte 127");
    rank_case(RANK_CSUM, 108, 128, 1, EXC_UNKNOWN,
              "REJECT with the checksum range ending at byte 127");
    rank_case(RANK_CSUM, 109, 128, 1, EXC_WINDOW, "REJECT with the checksum range across byte 127");
  endfunction

  task automatic add_rank();
    nwl_ctx_t ctx;
    nwl_ctx_t hand;
    rank_t    item;
    int       dut;
    int       bank;
    int       step;
    int       hdr_type;
    list_rank();
    for (int n = 0; n < DUT_COUNT * BANK_COUNT * rank_list.size(); n++) begin
      item = rank_list[n/(DUT_COUNT*BANK_COUNT)];
      dut = (n / BANK_COUNT) % DUT_COUNT;
      bank = n % BANK_COUNT;
      ctx = ctx_new(item.index, item.offset, item.win_len, item.long_pkt);
      ctx = fill_window(ctx);
      ctx = trim(ctx);
      ctx.epoch = 8'(2 * $urandom_range(0, 127) + bank);
      step = dut_step(dut);
      hdr_type = (item.index == RANK_INVALID) ? 0 : RANK_TYPE_BASE + item.index;
      hand = set_exc(ctx, item.kind, step, hdr_type, (item.offset > 255) ? 255 : item.offset);
      directed(dut, ctx, hand, $sformatf("%s, step %0d, bank %0d", item.name, step, bank));
    end
  endtask

  // ===========================================================================
  // Random tables and contexts
  // ===========================================================================
  function automatic nwl_uc_word_t random_word();
    nwl_uc_word_t word;
    word = '0;
    word.ctrl.valid = ($urandom_range(0, 15) != 0);
    word.ctrl.hdr_type = TYPE_BITS'($urandom_range(0, 7));
    word.ctrl.region_off = ($urandom_range(0, 3) == 0) ? REGION_OFF_BITS'($urandom_range(0, 63)) :
        REGION_OFF_BITS'($urandom_range(0, 8));
    word.ctrl.map_en = 1'($urandom);
    word.ctrl.csum_en = ($urandom_range(0, 3) == 0);
    word.ctrl.sel_src = 3'($urandom_range(0, 7));
    word.ctrl.size_src = ($urandom_range(0, 1) == 0) ? 3'(RES_CONST) : 3'($urandom_range(0, 7));
    for (int k = 0; k < FIELD_COUNT; k++) begin
      word.ext[k].en = ($urandom_range(0, 2) != 0);
      word.ext[k].look = ($urandom_range(0, 4) == 0);
      word.ext[k].bit_off = ($urandom_range(0, 7) == 0) ? BIT_OFF_BITS'($urandom) :
          BIT_OFF_BITS'($urandom_range(0, 200));
      word.ext[k].width_m1 = WIDTH_BITS'($urandom);
    end
    if ($urandom_range(0, 1) == 0) begin
      word.stride = 2'($urandom_range(1, 3));
      word.stride_field = 3'($urandom);
    end else begin
      word.stride = 2'd0;
      word.stride_field = 3'($urandom);
    end
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int o = 0; o < OPND_COUNT; o++) begin
        word.pipe[p].opnd[o] = 4'($urandom);
      end
      for (int o = 0; o < OP_COUNT; o++) begin
        word.pipe[p].op[o] = ($urandom_range(0, 1) == 0) ? 4'(OP_PASS) : 4'($urandom);
      end
    end
    for (int w = 0; w < KW_COUNT; w++) begin
      word.kw[w].en = ($urandom_range(0, 2) != 0);
      word.kw[w].copy = 1'($urandom);
      word.kw[w].src = (word.kw[w].copy && ($urandom_range(0, 3) != 0)) ?
          KW_SRC_BITS'($urandom_range(0, 24)) : KW_SRC_BITS'($urandom);
      word.kw[w].key_off = KEY_OFF_BITS'($urandom);
      word.kw[w].count_m1 = KW_COUNT_BITS'($urandom);
      // A committed word never copies past region byte 63
      if (word.kw[w].copy && (int'(word.kw[w].src) + int'(word.kw[w].count_m1) >= REGION_BYTES)) begin
        word.kw[w].count_m1 = KW_COUNT_BITS'(REGION_BYTES - 1 - int'(word.kw[w].src));
      end
    end
    word.consts[0] = CONST_BITS'($urandom_range(0, 3));
    case ($urandom_range(
        0, 7
    ))
      0:       word.consts[1] = CONST_BITS'($urandom);
      1:       word.consts[1] = '0;
      default: word.consts[1] = CONST_BITS'($urandom_range(1, 48));
    endcase
    word.consts[2] = CONST_BITS'($urandom);
    return word;
  endfunction

  function automatic nwl_tc_entry_t random_entry();
    nwl_tc_entry_t entry;
    entry.valid = ($urandom_range(0, 7) != 0);
    entry.action = ($urandom_range(0, 3) == 0) ? 2'($urandom) : 2'($urandom_range(0, 1));
    entry.next_index = UC_INDEX_BITS'($urandom);
    entry.value = {TYPE_BITS'($urandom_range(0, 7)), SELECT_BITS'($urandom_range(0, 3))};
    entry.mask = {
      TYPE_BITS'($urandom_range(0, 1) ? 8'hff : 8'h07),
      SELECT_BITS'(($urandom_range(0, 1) == 0) ? 32'h0 : 32'h3)
    };
    return entry;
  endfunction

  function automatic void load_random();
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        for (int index = 0; index < UC_DEPTH; index++) begin
          write_uc(dut, bank, index, random_word());
        end
        for (int index = 0; index < TC_ENTRIES; index++) begin
          write_tc(dut, bank, index, random_entry());
        end
      end
    end
  endfunction

  // Checksum words that reach the checksum: constant size, look-ahead fields
  // and value writes only, and a first transition entry that matches all
  function automatic nwl_uc_word_t random_csum_word();
    nwl_uc_word_t word;
    word = random_word();
    word.ctrl.valid = 1'b1;
    word.ctrl.csum_en = 1'b1;
    word.ctrl.size_src = 3'(RES_CONST);
    for (int k = 0; k < FIELD_COUNT; k++) begin
      word.ext[k].look = 1'b1;
    end
    for (int w = 0; w < KW_COUNT; w++) begin
      word.kw[w].copy = 1'b0;
      word.kw[w].src  = KW_SRC_BITS'($urandom_range(0, 14));
    end
    word.consts[1] = CONST_BITS'($urandom_range(0, 70));
    return word;
  endfunction

  function automatic void load_random_csum();
    nwl_tc_entry_t entry;
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        for (int index = 0; index < UC_DEPTH; index++) begin
          write_uc(dut, bank, index, random_csum_word());
        end
        entry =
            tc_new(0, 0, 0, nwl_action_e'($urandom_range(0, 1)), $urandom_range(0, UC_DEPTH - 1));
        entry.mask = '0;
        write_tc(dut, bank, 0, entry);
      end
    end
  endfunction

  function automatic nwl_ctx_t random_ctx(input int dut);
    nwl_ctx_t ctx;
    int       pick;
    bit       long_pkt;
    int       win_len;
    long_pkt = ($urandom_range(0, 2) == 0);
    if (long_pkt) begin
      win_len = WIN_BYTES;
    end else if ($urandom_range(0, 3) == 0) begin
      win_len = int'($urandom_range(1, WIN_BYTES));
    end else begin
      win_len = int'($urandom_range(80, WIN_BYTES));
    end
    pick = $urandom_range(0, 15);
    ctx = ctx_new(
        int'($urandom_range(
            0, UC_DEPTH - 1
        )),
        (pick == 0) ? int'($urandom_range(
            0, 65535
        )) : (pick < 4) ? int'($urandom_range(
            0, 127
        )) : int'($urandom_range(
            0, 24
        )),
        win_len,
        long_pkt
    );
    for (int i = 0; i < WIN_BYTES / 4; i++) begin
      ctx.window[32*i+:32] = $urandom;
    end
    ctx       = trim(ctx);
    ctx.epoch = EPOCH_BITS'($urandom);
    for (int i = 0; i < KEY_BYTES / 4; i++) begin
      ctx.key[32*i+:32] = ($urandom_range(0, 1) == 0) ? 32'h0 : $urandom;
    end
    ctx.map_count = (dut == 0) ? '0 : MAP_CNT_BITS'($urandom_range(0, LAST_STEP));
    for (int i = 0; i < int'(ctx.map_count); i++) begin
      ctx.map[i] = 16'($urandom);
    end
    pick = $urandom_range(0, 9);
    if (pick == 0) begin
      ctx.state = ST_DONE;
    end else if (pick == 1) begin
      ctx = set_exc(
          ctx,
          nwl_exc_kind_e'($urandom_range(
              1, 10
          )),
          $urandom_range(
              0, 15
          ),
          $urandom_range(
              0, 255
          ),
          $urandom_range(
              0, 255)
      );
    end
    return ctx;
  endfunction

  // Sets one available word of the checksum range of a constant-size word so
  // that the sum passes, as random bytes almost never do
  function automatic nwl_ctx_t csum_patch(input nwl_ctx_t ctx, input int dut);
    nwl_uc_word_t        word;
    int                  size;
    int                  base;
    int                  slot;
    logic         [ 7:0] region[REGION_BYTES];
    logic         [15:0] rest;
    if (ctx.state != ST_ACTIVE) begin
      return ctx;
    end
    word = uc_image[dut][int'(ctx.epoch[0])][ctx.index];
    if (!word.ctrl.valid || !word.ctrl.csum_en || (word.ctrl.size_src != 3'(RES_CONST))) begin
      return ctx;
    end
    size = int'(word.consts[1]);
    base = int'(ctx.offset) + int'(word.ctrl.region_off);
    if ((size < 2) || (size > REGION_BYTES)) begin
      return ctx;
    end
    slot = 2 * $urandom_range(0, size / 2 - 1);
    if (base + slot + 1 >= int'(ctx.win_len)) begin
      return ctx;
    end
    ctx.window[8*(base+slot)+:16] = '0;
    for (int j = 0; j < REGION_BYTES; j++) begin
      region[j] = (base + j < int'(ctx.win_len)) ? ctx.window[8*(base+j)+:8] : 8'h00;
    end
    rest = ~model_csum(region, size);
    ctx.window[8*(base+slot)+:8] = rest[15:8];
    ctx.window[8*(base+slot+1)+:8] = rest[7:0];
    return ctx;
  endfunction

  // Transition entries are invalid after reset, before any entry is written
  task automatic check_reset_entries();
    nwl_uc_word_t word;
    nwl_ctx_t     ctx;
    nwl_ctx_t     hand;
    for (int index = 0; index < TC_ENTRIES; index++) begin
      tc_image[0][0][index] = '0;
    end
    word = uc_new(8'h01, 0, 1, RES_P0, RES_CONST);
    word = uc_field(word, 0, 96, 16, 0);
    word = uc_pipe(word, 0, OPND_F0, OP_PASS, OPND_ZERO, OP_PASS, OPND_ZERO);
    word = uc_const(word, 0, 14, 0);
    write_uc(0, 0, UC_ETH, word);
    wait_tables();
    ctx  = ctx_new(UC_ETH, 0, 98, 0);
    ctx  = put_ethernet(ctx, 0, 16'h0800);
    ctx  = trim(ctx);
    hand = set_exc(ctx, EXC_UNKNOWN, 0, 8'h01, 0);
    directed(0, ctx, hand, "no valid entry after reset");
    wait_idle();
  endtask

  task automatic add_random(input int count);
    for (int n = 0; n < count; n++) begin
      for (int dut = 0; dut < DUT_COUNT; dut++) begin
        for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
          nwl_ctx_t ctx;
          ctx = random_ctx(dut);
          if ($urandom_range(0, 1) == 0) begin
            ctx = csum_patch(ctx, dut);
          end
          add_case(dut, engine, ctx, 0, ctx, $sformatf("random %0d", n));
        end
      end
    end
  endtask

  // ===========================================================================
  // Microcode errors
  // ===========================================================================
  localparam int ECC_CASES = 12;

  nwl_ecc_evt_t evt_log       [DUT_COUNT][ENGINE_COUNT][$];
  int           ecc_words = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int dut = 0; dut < DUT_COUNT; dut++) begin
        for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
          if (ecc_evt[dut][engine] !== '0) begin
            evt_log[dut][engine].push_back(ecc_evt[dut][engine]);
          end
        end
      end
    end
  end

  // One stored bit of one copy, through the RAM backdoor
  task automatic flip_bit(input int dut, input int bank, input int engine, input int index,
                          input int bit_index);
    case ({
      dut[0], bank[0], engine[0]
    })
      3'b000:  u_stage_first.u_ucode.g_bank[0].g_engine[0].u_ram.backdoor_flip(index, bit_index);
      3'b001:  u_stage_first.u_ucode.g_bank[0].g_engine[1].u_ram.backdoor_flip(index, bit_index);
      3'b010:  u_stage_first.u_ucode.g_bank[1].g_engine[0].u_ram.backdoor_flip(index, bit_index);
      3'b011:  u_stage_first.u_ucode.g_bank[1].g_engine[1].u_ram.backdoor_flip(index, bit_index);
      3'b100:  u_stage_last.u_ucode.g_bank[0].g_engine[0].u_ram.backdoor_flip(index, bit_index);
      3'b101:  u_stage_last.u_ucode.g_bank[0].g_engine[1].u_ram.backdoor_flip(index, bit_index);
      3'b110:  u_stage_last.u_ucode.g_bank[1].g_engine[0].u_ram.backdoor_flip(index, bit_index);
      default: u_stage_last.u_ucode.g_bank[1].g_engine[1].u_ram.backdoor_flip(index, bit_index);
    endcase
  endtask

  // Random packets of both engines at one word, the reads counted
  task automatic word_cases(input int dut, input int bank, input int index, input string name,
                            output int reads[ENGINE_COUNT]);
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      reads[engine] = 0;
      for (int n = 0; n < 16; n++) begin
        nwl_ctx_t ctx;
        ctx          = random_ctx(dut);
        ctx.index    = UC_INDEX_BITS'(index);
        ctx.epoch[0] = 1'(bank);
        if (ctx.state == ST_ACTIVE) reads[engine]++;
        add_case(dut, engine, ctx, 0, ctx, name);
      end
    end
  endtask

  // Every event of every copy against the expected reads of one copy
  task automatic check_events(input int dut, input int engine, input int reads,
                              input nwl_ecc_evt_t want, input string name);
    for (int d = 0; d < DUT_COUNT; d++) begin
      for (int e = 0; e < ENGINE_COUNT; e++) begin
        int count;
        count = (d == dut && e == engine) ? reads : 0;
        checks++;
        if (evt_log[d][e].size() != count) begin
          fail($sformatf(
               "%s: dut %0d engine %0d gave %0d ECC events, expected %0d",
               name,
               d,
               e,
               evt_log[d][e].size(),
               count
               ));
        end
        foreach (evt_log[d][e][n]) begin
          if (evt_log[d][e][n] !== want) begin
            fail($sformatf("%s: ECC event %h, expected %h", name, evt_log[d][e][n], want));
          end
        end
        evt_log[d][e].delete();
      end
    end
  endtask

  // One copy of one word with a single error, then a double error in the
  // same chunk, read by packets of both engines and by a CMD read
  task automatic ecc_word(input int dut, input int engine);
    int                               bank;
    int                               index;
    int                               first;
    int                               second;
    int                               chunk;
    int                               reads     [ENGINE_COUNT];
    string                            name;
    nwl_ecc_evt_t                     want;
    logic         [UC_STORE_BITS-1:0] stored;
    logic         [      UC_BITS-1:0] data;
    int                               ref_chunk;

    bank = $urandom_range(0, BANK_COUNT - 1);
    index = $urandom_range(0, UC_DEPTH - 1);
    first = $urandom_range(0, UC_STORE_BITS - 1);
    chunk = first / CW_BITS;
    second = chunk * CW_BITS + ((first % CW_BITS) + $urandom_range(1, CW_BITS - 1)) % CW_BITS;
    name = $sformatf(
        "ECC dut %0d engine %0d bank %0d word %0d bits %0d %0d",
        dut,
        engine,
        bank,
        index,
        first,
        second
    );
    ecc_words++;
    check_events(0, 0, 0, '0, "before the ECC cases");

    // Single error, corrected
    stored = store_word(uc_image[dut][bank][index]);
    flip_bit(dut, bank, engine, index, first);
    stored[first] = ~stored[first];
    @(posedge clk);
    word_cases(dut, bank, index, {name, " single"}, reads);
    wait_idle();

    // CMD reads of a bank that no packet uses
    want = '{
        corrected: 1'b1,
        uncorrectable: 1'b0,
        chunk: 3'(chunk),
        bank: 1'(bank),
        index: 4'(index)
    };
    if (engine == 0) begin
      read_back(TBL_UCODE, dut, bank, index);
      access_queue[$].expect_ecc = want;
    end
    wait_idle();
    wait_tables();
    check_events(dut, engine, reads[engine], want, {name, " single"});

    // Double error, uncorrectable: ECC for the packets of this engine only
    flip_bit(dut, bank, engine, index, second);
    stored[second] = ~stored[second];
    uc_uncorrectable[dut][bank][engine][index] = 1'b1;
    @(posedge clk);
    word_cases(dut, bank, index, {name, " double"}, reads);
    wait_idle();
    if (read_word(stored, data, ref_chunk) != SECDED_UNCORRECTABLE || ref_chunk != chunk) begin
      fail($sformatf("%s: reference does not flag the double error", name));
    end
    want.corrected     = 1'b0;
    want.uncorrectable = 1'b1;
    if (engine == 0) begin
      tbl_access(1'b0, TBL_UCODE, dut, bank, index, TBL_DATA_BITS'(data));
      access_queue[$].expect_ecc = want;
    end
    wait_idle();
    wait_tables();
    check_events(dut, engine, reads[engine], want, {name, " double"});

    // A rewrite stores a clean word in both copies
    uc_uncorrectable[dut][bank][engine][index] = 1'b0;
    write_uc(dut, bank, index, uc_image[dut][bank][index]);
    wait_tables();
    word_cases(dut, bank, index, {name, " rewritten"}, reads);
    wait_idle();
    check_events(0, 0, 0, '0, {name, " rewritten"});
  endtask

  task automatic ecc_cases();
    for (int n = 0; n < ECC_CASES; n++) begin
      ecc_word(n % DUT_COUNT, (n / DUT_COUNT) % ENGINE_COUNT);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  task automatic run_rank();
    load_rank();
    check_read_back();
    wait_tables();
    add_rank();
    wait_idle();
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      $display("step %0d rank outcomes: UNKNOWN %0d TRUNCATED %0d WINDOW %0d", dut_step(dut),
               outcome[dut][EXC_UNKNOWN], outcome[dut][EXC_TRUNCATED], outcome[dut][EXC_WINDOW]);
    end
    $display("checks %0d, errors %0d", checks, errors);
    verdict(errors, "tb_nwl_stage");

    // The verdict ends the run with this time step, so the process must not
    // go on into the full sequence meanwhile
    wait (0);
  endtask

  initial begin
    int seed;
    seed = plusarg_seed();
    void'($urandom(seed));

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Exception rank alone, which ends the run
    if ($test$plusargs("exc_rank")) run_rank();

    check_reset_entries();
    load_directed();
    check_read_back();
    wait_tables();
    add_directed();
    wait_idle();
    $display("directed: %0d checks, %0d errors", checks, errors);

    load_random();
    check_read_back();
    wait_tables();
    gaps_on = 1;
    add_random(RANDOM_COUNT);
    wait_idle();

    load_random_csum();
    wait_tables();
    add_random(CSUM_RANDOM_COUNT);
    wait_idle();
    repeat (4) @(posedge clk);

    gaps_on = 0;
    ecc_cases();
    $display("ECC: %0d words with a single and then a double error", ecc_words);

    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      string line;
      line = $sformatf(
          "step %0d outcomes: active %0d done %0d",
          dut_step(
              dut
          ),
          continue_count[dut],
          done_count[dut]
      );
      for (int kind = 1; kind <= EXC_DEPTH; kind++) begin
        line = {line, $sformatf(" %s %0d", nwl_exc_kind_e'(kind), outcome[dut][kind])};
      end
      $display("%s", line);
    end
    for (int dut = 0; dut < DUT_COUNT; dut++) begin
      $display("step %0d checksum passes %0d", dut_step(dut), csum_passed[dut]);
    end
    $display("checks %0d, errors %0d", checks, errors);
    verdict(errors, "tb_nwl_stage");
  end

  initial begin
    #(TIMEOUT * 10 * 4);
    $display("TEST FAILED");
    $fatal(1, "simulation time-out");
  end

endmodule
