// =============================================================================
// tb_nwl_extalu.sv : Unit test of nwl_loc, nwl_ext and nwl_alu
// =============================================================================

module tb_nwl_extalu;
  import nwl_pkg::*;
  import nwl_tb_unit_pkg::*;

  // ===========================================================================
  // Test plan
  // ===========================================================================
  localparam int LOC_LATENCY = 1;
  localparam int EXT_LATENCY = 1;
  localparam int ALU_LATENCY = 3;

  localparam int LOC_SWEEP_OFFSETS = 192;
  localparam int LOC_SWEEP_CYCLES = LOC_SWEEP_OFFSETS * (1 << REGION_OFF_BITS);
  localparam int LOC_RANDOM_CYCLES = 3000;

  localparam int EXT_COMBOS = (1 << BIT_OFF_BITS) * (1 << WIDTH_BITS);
  localparam int EXT_STRIDE = 2053;
  localparam int EXT_RANDOM_CYCLES = 4000;
  localparam int STRIDE_CODES = 4;
  localparam int GATHER_SWEEP_CYCLES = (STRIDE_CODES - 1) * EXT_COMBOS;
  localparam int GATHER_FIELD_STEP = 3;
  localparam int CTZ_BINS = 4;

  localparam int OPCODE_CODES = 16;
  localparam int OPND_CODES = 16;
  localparam int RES_CODES = 8;
  localparam int CORNER_COUNT = 14;
  localparam int ALU_DIRECTED_CYCLES = OPCODE_CODES * CORNER_COUNT * CORNER_COUNT;
  localparam int ALU_RANDOM_CYCLES = 20000;

  localparam int REPORT_LIMIT = 20;
  localparam int UNIT_LOC = 0;
  localparam int UNIT_EXT = 1;
  localparam int UNIT_ALU = 2;
  localparam int UNIT_COUNT = 3;

  localparam logic [VALUE_BITS-1:0] CORNERS[CORNER_COUNT] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'h0000_0002,
      32'h0000_001F,
      32'h0000_0020,
      32'h0000_0021,
      32'h0000_003F,
      32'h0000_FFFF,
      32'h7FFF_FFFF,
      32'h8000_0000,
      32'hFFFF_FFFE,
      32'hFFFF_FFFF,
      32'h1234_5678,
      32'hDEAD_BEEF
  };

  // ===========================================================================
  // Clock and devices under test
  // ===========================================================================
  logic clk;

  logic [WIN_BITS-1:0] loc_window;
  logic [WIN_LEN_BITS-1:0] loc_win_len;
  logic [OFFSET_BITS-1:0] loc_offset;
  logic [REGION_OFF_BITS-1:0] loc_region_off;
  logic [REGION_BITS-1:0] loc_region;
  logic [REGION_BYTES-1:0] loc_avail;

  logic [REGION_BITS-1:0] ext_region;
  logic [REGION_BYTES-1:0] ext_avail;
  nwl_uc_ext_t [FIELD_COUNT-1:0] ext_ctrl;
  nwl_stride_e ext_stride;
  logic [FIELD_SEL_BITS-1:0] ext_stride_field;
  logic [FIELD_COUNT-1:0][FIELD_BITS-1:0] ext_field;
  logic [FIELD_COUNT-1:0] ext_touch;

  logic [FIELD_COUNT-1:0][FIELD_BITS-1:0] alu_field;
  nwl_uc_pipe_t [PIPE_COUNT-1:0] alu_pipe;
  logic [CONST_COUNT-1:0][CONST_BITS-1:0] alu_const;
  logic [2:0] alu_sel_src;
  logic [2:0] alu_size_src;
  logic [OFFSET_BITS-1:0] alu_offset;
  logic [WIN_LEN_BITS-1:0] alu_win_len;
  logic [PORT_BITS-1:0] alu_port;
  logic [PIPE_COUNT-1:0][VALUE_BITS-1:0] alu_result;
  logic [SELECT_BITS-1:0] alu_select;
  logic [VALUE_BITS-1:0] alu_size;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  nwl_loc u_loc (
      .i_clk       (clk),
      .i_window    (loc_window),
      .i_win_len   (loc_win_len),
      .i_offset    (loc_offset),
      .i_region_off(loc_region_off),
      .o_region    (loc_region),
      .o_avail     (loc_avail)
  );

  nwl_ext u_ext (
      .i_clk          (clk),
      .i_region       (ext_region),
      .i_avail        (ext_avail),
      .i_ext          (ext_ctrl),
      .i_stride       (ext_stride),
      .i_stride_field (ext_stride_field),
      .o_field        (ext_field),
      .o_touch_unavail(ext_touch)
  );

  nwl_alu u_alu (
      .i_clk     (clk),
      .i_field   (alu_field),
      .i_pipe    (alu_pipe),
      .i_const   (alu_const),
      .i_sel_src (alu_sel_src),
      .i_size_src(alu_size_src),
      .i_offset  (alu_offset),
      .i_win_len (alu_win_len),
      .i_port    (alu_port),
      .o_result  (alu_result),
      .o_select  (alu_select),
      .o_size    (alu_size)
  );

  // ===========================================================================
  // Random numbers, one xorshift stream per unit
  // ===========================================================================
  logic [63:0] rng_state[UNIT_COUNT];

  function automatic logic [31:0] rand32(input int unit);
    logic [63:0] state;
    logic [63:0] product;
    state = rng_state[unit];
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    rng_state[unit] = state;
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  function automatic int rand_below(input int unit, input int limit);
    return int'(rand32(unit) % 32'(limit));
  endfunction

  // ===========================================================================
  // Reference models, written from the Programming Reference, section 2
  // ===========================================================================

  // Section 2.1
  function automatic void model_loc(
      input logic [WIN_BITS-1:0] window, input int win_len, input int offset, input int region_off,
      output logic [REGION_BITS-1:0] region, output logic [REGION_BYTES-1:0] avail);
    int position;
    region = '0;
    avail  = '0;
    for (int j = 0; j < REGION_BYTES; j++) begin
      position = offset + region_off + j;
      if (position < WIN_BYTES && position < win_len) begin
        avail[j] = 1'b1;
        region[8*j+:8] = window[8*position+:8];
      end
    end
  endfunction

  // Section 2.2, one region bit at a time in network order
  function automatic logic [FIELD_BITS-1:0] model_field(input logic [REGION_BITS-1:0] region,
                                                        input nwl_uc_ext_t ctrl);
    logic [FIELD_BITS-1:0] value;
    int                    position;
    int                    width;
    logic                  bit_value;
    value = '0;
    width = int'(ctrl.width_m1) + 1;
    if (!ctrl.en) return '0;
    for (int i = 0; i < width; i++) begin
      position  = int'(ctrl.bit_off) + i;
      bit_value = 1'b0;
      if (position < REGION_BITS) begin
        bit_value = region[8*(position/8)+7-(position%8)];
      end
      value = {value[FIELD_BITS-2:0], bit_value};
    end
    return value;
  endfunction

  // Section 2.2, strided field: bit i is region bit b + 8Si, zero past bit 511
  function automatic logic [FIELD_BITS-1:0] model_gather(input logic [REGION_BITS-1:0] region,
                                                         input nwl_uc_ext_t ctrl, input int code);
    logic [FIELD_BITS-1:0] value;
    int                    element_bits;
    int                    position;
    value        = '0;
    element_bits = 8 * (1 << code);
    if (!ctrl.en) return '0;
    for (int i = 0; i <= int'(ctrl.width_m1); i++) begin
      position = int'(ctrl.bit_off) + element_bits * i;
      if (position < REGION_BITS) begin
        value[i] = region[8*(position/8)+7-(position%8)];
      end
    end
    return value;
  endfunction

  function automatic logic model_touch(input logic [REGION_BYTES-1:0] avail,
                                       input nwl_uc_ext_t ctrl);
    int   first;
    int   last;
    logic touch;
    touch = 1'b0;
    first = int'(ctrl.bit_off) / 8;
    last  = (int'(ctrl.bit_off) + int'(ctrl.width_m1)) / 8;
    if (last > REGION_BYTES - 1) last = REGION_BYTES - 1;
    for (int j = first; j <= last; j++) begin
      if (!avail[j]) touch = 1'b1;
    end
    return ctrl.en && touch;
  endfunction

  typedef struct {
    logic [FIELD_COUNT-1:0][FIELD_BITS-1:0] field;
    logic [CONST_COUNT-1:0][CONST_BITS-1:0] consts;
    int offset;
    int win_len;
    int port;
  } alu_in_t;

  // Section 2.3, operand sources
  function automatic logic [VALUE_BITS-1:0] model_operand(input alu_in_t in, input int code);
    case (code)
      0, 1, 2, 3, 4, 5, 6, 7: return in.field[code];
      8: return {16'h0000, in.consts[0]};
      9: return {16'h0000, in.consts[1]};
      10: return {16'h0000, in.consts[2]};
      11: return {in.consts[1], in.consts[0]};
      12: return 32'h0;
      13: return 32'(in.offset);
      14: return 32'(in.win_len);
      15: return 32'(in.port);
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [VALUE_BITS-1:0] model_pipe(input alu_in_t in, input nwl_uc_pipe_t pipe);
    logic [VALUE_BITS-1:0] value;
    value = model_operand(in, int'(pipe.opnd[0]));
    for (int i = 1; i <= OP_COUNT; i++) begin
      value = model_op(int'(pipe.op[i-1]), value, model_operand(in, int'(pipe.opnd[i])));
    end
    return value;
  endfunction

  // Section 2.4, the constant differs between select and size
  function automatic logic [VALUE_BITS-1:0] model_result(
      input int code, input logic [PIPE_COUNT-1:0][VALUE_BITS-1:0] pipes,
      input logic [CONST_BITS-1:0] constant);
    case (code)
      0: return pipes[0];
      1: return pipes[1];
      2: return pipes[2];
      3: return {16'h0000, constant};
      4: return (pipes[0] != 0) ? pipes[1] : pipes[2];
      default: return 32'h0;
    endcase
  endfunction

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int errors;
  int loc_checks;
  int ext_checks;
  int alu_checks;
  logic [UNIT_COUNT-1:0] unit_done;

  // Coverage
  int ext_touch_seen[2];
  int ext_disabled_seen;
  int ext_combo_seen[FIELD_COUNT][EXT_COMBOS];
  int ext_gather_seen[STRIDE_CODES][EXT_COMBOS];
  int ext_gather_field_seen[STRIDE_CODES][FIELD_COUNT];
  int ext_gather_past_seen;
  int ext_gather_disabled_seen;
  int alu_ctz_seen[CTZ_BINS];
  int loc_partial_seen;
  int loc_none_seen;
  int loc_full_seen;
  int alu_op_seen[PIPE_COUNT][OP_COUNT][OPCODE_CODES];
  int alu_opnd_seen[PIPE_COUNT][OPND_COUNT][OPND_CODES];
  int alu_sel_seen[RES_CODES];
  int alu_size_seen[RES_CODES];
  int alu_ite_seen[2][2];
  int alu_corner_seen[OPCODE_CODES][CORNER_COUNT][CORNER_COUNT];

  function automatic void report_error(input string message);
    count_error(errors, REPORT_LIMIT, $sformatf("ERROR %0t: %s", $time, message));
  endfunction

  // ===========================================================================
  // nwl_loc
  // ===========================================================================
  typedef struct packed {
    logic [REGION_BITS-1:0]  region;
    logic [REGION_BYTES-1:0] avail;
    logic [OFFSET_BITS-1:0]  offset;
    logic [7:0]              region_off;
    logic [7:0]              win_len;
  } loc_exp_t;

  localparam int LOC_LEN_CORNERS = 12;
  localparam int LOC_LEN_TABLE[LOC_LEN_CORNERS] = '{
      0,
      1,
      2,
      63,
      64,
      65,
      100,
      126,
      127,
      128,
      129,
      255
  };
  localparam int LOC_OFFSET_CORNERS = 10;
  localparam int LOC_OFFSET_TABLE[LOC_OFFSET_CORNERS] = '{
      0,
      64,
      127,
      128,
      255,
      256,
      'hFFC0,
      'hFFC1,
      'hFFFE,
      'hFFFF
  };

  task automatic run_loc();
    loc_exp_t expected   [$];
    loc_exp_t entry;
    loc_exp_t head;
    int       total;
    int       offset;
    int       region_off;
    int       win_len;
    total = LOC_SWEEP_CYCLES + LOC_RANDOM_CYCLES + LOC_LATENCY;
    for (int n = 0; n < total; n++) begin
      @(negedge clk);
      if (n < LOC_SWEEP_CYCLES) begin
        offset     = n / (1 << REGION_OFF_BITS);
        region_off = n % (1 << REGION_OFF_BITS);
      end else if (rand_below(UNIT_LOC, 2) == 0) begin
        offset     = LOC_OFFSET_TABLE[rand_below(UNIT_LOC, LOC_OFFSET_CORNERS)];
        region_off = rand_below(UNIT_LOC, 1 << REGION_OFF_BITS);
      end else begin
        offset     = rand_below(UNIT_LOC, 1 << OFFSET_BITS);
        region_off = rand_below(UNIT_LOC, 1 << REGION_OFF_BITS);
      end
      if (rand_below(UNIT_LOC, 2) == 0) begin
        win_len = LOC_LEN_TABLE[rand_below(UNIT_LOC, LOC_LEN_CORNERS)];
      end else begin
        win_len = rand_below(UNIT_LOC, WIN_BYTES + 1);
      end
      for (int w = 0; w < WIN_BITS / 32; w++) begin
        loc_window[32*w+:32] = rand32(UNIT_LOC);
      end
      loc_win_len    = WIN_LEN_BITS'(win_len);
      loc_offset     = OFFSET_BITS'(offset);
      loc_region_off = REGION_OFF_BITS'(region_off);
      model_loc(loc_window, win_len, offset, region_off, entry.region, entry.avail);
      entry.offset     = loc_offset;
      entry.region_off = 8'(region_off);
      entry.win_len    = 8'(win_len);

      // Outputs must not follow the new inputs
      #1;
      if (expected.size() == LOC_LATENCY) begin
        head = expected.pop_front();
        loc_checks++;
        if (loc_region !== head.region || loc_avail !== head.avail) begin
          report_error($sformatf(
                       "loc offset %0d+%0d len %0d: avail %h exp %h, region %h exp %h",
                       head.offset,
                       head.region_off,
                       head.win_len,
                       loc_avail,
                       head.avail,
                       loc_region,
                       head.region
                       ));
        end
        if (head.avail == '0) loc_none_seen++;
        else if (&head.avail) loc_full_seen++;
        else loc_partial_seen++;
      end
      expected.push_back(entry);
    end
    unit_done[UNIT_LOC] = 1'b1;
  endtask

  // ===========================================================================
  // nwl_ext
  // ===========================================================================
  typedef struct packed {
    logic [FIELD_COUNT-1:0][FIELD_BITS-1:0] field;
    logic [FIELD_COUNT-1:0]                 touch;
    nwl_uc_ext_t [FIELD_COUNT-1:0]          ctrl;
    nwl_stride_e                            stride;
    logic [FIELD_SEL_BITS-1:0]              stride_field;
  } ext_exp_t;

  task automatic run_ext();
    ext_exp_t expected[$];
    ext_exp_t entry;
    ext_exp_t head;
    int       total;
    int       combo;
    int       count;
    int       sweep;
    int       code;
    int       chosen;
    total = EXT_COMBOS + GATHER_SWEEP_CYCLES + EXT_RANDOM_CYCLES + EXT_LATENCY;
    for (int n = 0; n < total; n++) begin
      @(negedge clk);
      for (int w = 0; w < REGION_BITS / 32; w++) begin
        ext_region[32*w+:32] = rand32(UNIT_EXT);
      end

      // Availability: prefix, scattered or full
      case (rand_below(
          UNIT_EXT, 3
      ))
        0: begin
          count = rand_below(UNIT_EXT, REGION_BYTES + 1);
          for (int j = 0; j < REGION_BYTES; j++) ext_avail[j] = (j < count);
        end
        1: begin
          ext_avail = {rand32(UNIT_EXT), rand32(UNIT_EXT)} | {rand32(UNIT_EXT), rand32(UNIT_EXT)};
        end
        default: ext_avail = '1;
      endcase

      // Every field sweeps all offsets and widths, then random controls
      for (int k = 0; k < FIELD_COUNT; k++) begin
        if (n < EXT_COMBOS) begin
          combo          = (n + k * EXT_STRIDE) % EXT_COMBOS;
          ext_ctrl[k].en = 1'b1;
          ext_combo_seen[k][combo]++;
        end else begin
          combo          = rand_below(UNIT_EXT, EXT_COMBOS);
          ext_ctrl[k].en = (rand_below(UNIT_EXT, 4) != 0);
        end
        ext_ctrl[k].bit_off  = BIT_OFF_BITS'(combo >> WIDTH_BITS);
        ext_ctrl[k].width_m1 = WIDTH_BITS'(combo);
        ext_ctrl[k].look     = rand_below(UNIT_EXT, 2) != 0;
      end

      // Strided field: none during the plain sweep, then every stride on
      // every offset and width, then random
      if (n < EXT_COMBOS) begin
        code   = 0;
        chosen = rand_below(UNIT_EXT, FIELD_COUNT);
      end else if (n < EXT_COMBOS + GATHER_SWEEP_CYCLES) begin
        sweep                     = n - EXT_COMBOS;
        code                      = 1 + sweep / EXT_COMBOS;
        combo                     = sweep % EXT_COMBOS;
        chosen                    = (sweep * GATHER_FIELD_STEP) % FIELD_COUNT;
        ext_ctrl[chosen].bit_off  = BIT_OFF_BITS'(combo >> WIDTH_BITS);
        ext_ctrl[chosen].width_m1 = WIDTH_BITS'(combo);
        ext_ctrl[chosen].en       = 1'b1;
        ext_gather_seen[code][combo]++;
      end else begin
        code   = rand_below(UNIT_EXT, STRIDE_CODES);
        chosen = rand_below(UNIT_EXT, FIELD_COUNT);
      end
      ext_stride       = nwl_stride_e'(code);
      ext_stride_field = FIELD_SEL_BITS'(chosen);
      for (int k = 0; k < FIELD_COUNT; k++) begin
        if (code != 0 && k == chosen) begin
          entry.field[k] = model_gather(ext_region, ext_ctrl[k], code);
          entry.touch[k] = 1'b0;
          ext_gather_field_seen[code][k]++;
          if (!ext_ctrl[k].en) ext_gather_disabled_seen++;
          else if (int'(ext_ctrl[k].bit_off) + 8 * (1 << code) * int'(ext_ctrl[k].width_m1)
                   >= REGION_BITS)
            ext_gather_past_seen++;
        end else begin
          entry.field[k] = model_field(ext_region, ext_ctrl[k]);
          entry.touch[k] = model_touch(ext_avail, ext_ctrl[k]);
        end
      end
      entry.ctrl         = ext_ctrl;
      entry.stride       = ext_stride;
      entry.stride_field = ext_stride_field;

      #1;
      if (expected.size() == EXT_LATENCY) begin
        head = expected.pop_front();
        ext_checks++;
        for (int k = 0; k < FIELD_COUNT; k++) begin
          if (ext_field[k] !== head.field[k] || ext_touch[k] !== head.touch[k]) begin
            report_error($sformatf(
                         "ext F%0d stride %0d on F%0d en %0b b %0d w %0d: value %h exp %h, touch %0b exp %0b",
                         k,
                         head.stride,
                         head.stride_field,
                         head.ctrl[k].en,
                         head.ctrl[k].bit_off,
                         head.ctrl[k].width_m1 + 1,
                         ext_field[k],
                         head.field[k],
                         ext_touch[k],
                         head.touch[k]
                         ));
          end
          if (!head.ctrl[k].en) ext_disabled_seen++;
          else ext_touch_seen[head.touch[k]]++;
        end
      end
      expected.push_back(entry);
    end
    unit_done[UNIT_EXT] = 1'b1;
  endtask

  // ===========================================================================
  // nwl_alu
  // ===========================================================================
  typedef struct packed {
    logic [PIPE_COUNT-1:0][VALUE_BITS-1:0] result;
    logic [SELECT_BITS-1:0]                select;
    logic [VALUE_BITS-1:0]                 size;
    logic [2:0]                            sel_src;
    logic [2:0]                            size_src;
  } alu_exp_t;

  // Results 0, 1 to 14, 15 to 31 and 32
  function automatic void count_ctz(input logic [VALUE_BITS-1:0] count);
    if (count == 0) alu_ctz_seen[0]++;
    else if (count <= 14) alu_ctz_seen[1]++;
    else if (count <= 31) alu_ctz_seen[2]++;
    else alu_ctz_seen[3]++;
  endfunction

  function automatic logic [VALUE_BITS-1:0] alu_value(input int unit);
    if (rand_below(unit, 2) == 0) return CORNERS[rand_below(unit, CORNER_COUNT)];
    return rand32(unit);
  endfunction

  function automatic logic [CONST_BITS-1:0] alu_constant(input int unit);
    logic [VALUE_BITS-1:0] value;
    value = alu_value(unit);
    return value[CONST_BITS-1:0];
  endfunction

  task automatic run_alu();
    alu_exp_t expected    [$];
    alu_exp_t entry;
    alu_exp_t head;
    alu_in_t  in;
    int       total;
    int       opcode;
    int       x_index;
    int       y_index;
    int       position;
    int       corner_pair;
    total = ALU_DIRECTED_CYCLES + ALU_RANDOM_CYCLES + ALU_LATENCY;
    for (int n = 0; n < total; n++) begin
      @(negedge clk);
      for (int k = 0; k < FIELD_COUNT; k++) alu_field[k] = alu_value(UNIT_ALU);
      for (int c = 0; c < CONST_COUNT; c++) alu_const[c] = alu_constant(UNIT_ALU);
      alu_offset   = OFFSET_BITS'(alu_value(UNIT_ALU));
      alu_win_len  = WIN_LEN_BITS'(rand_below(UNIT_ALU, WIN_BYTES + 1));
      alu_port     = PORT_BITS'(rand32(UNIT_ALU));
      alu_sel_src  = 3'(rand32(UNIT_ALU));
      alu_size_src = 3'(rand32(UNIT_ALU));
      for (int p = 0; p < PIPE_COUNT; p++) begin
        alu_pipe[p] = nwl_uc_pipe_t'({rand32(UNIT_ALU), rand32(UNIT_ALU)});
      end

      // Directed: each opcode on every corner pair, at a rotating position
      if (n < ALU_DIRECTED_CYCLES) begin
        opcode = n / (CORNER_COUNT * CORNER_COUNT);
        for (int p = 0; p < PIPE_COUNT; p++) begin
          corner_pair                  = (n + p * 37) % (CORNER_COUNT * CORNER_COUNT);
          x_index                      = corner_pair / CORNER_COUNT;
          y_index                      = corner_pair % CORNER_COUNT;
          position                     = (n + p) % OP_COUNT;
          alu_field[2*p]               = CORNERS[x_index];
          alu_field[2*p+1]             = CORNERS[y_index];
          alu_pipe[p].opnd[0]          = 4'(2 * p);
          alu_pipe[p].opnd[position+1] = 4'(2 * p + 1);
          for (int i = 0; i < OP_COUNT; i++) alu_pipe[p].op[i] = OP_PASS;
          alu_pipe[p].op[position] = 4'(opcode);
          alu_corner_seen[opcode][x_index][y_index]++;
          if (opcode == int'(OP_CTZ)) begin
            count_ctz(model_op(opcode, CORNERS[x_index], CORNERS[y_index]));
          end
        end
      end

      in.field   = alu_field;
      in.consts  = alu_const;
      in.offset  = int'(alu_offset);
      in.win_len = int'(alu_win_len);
      in.port    = int'(alu_port);
      for (int p = 0; p < PIPE_COUNT; p++) begin
        entry.result[p] = model_pipe(in, alu_pipe[p]);

        for (int i = 0; i < OP_COUNT; i++) alu_op_seen[p][i][alu_pipe[p].op[i]]++;
        for (int i = 0; i < OPND_COUNT; i++) alu_opnd_seen[p][i][alu_pipe[p].opnd[i]]++;
      end
      entry.select   = model_result(int'(alu_sel_src), entry.result, alu_const[0]);
      entry.size     = model_result(int'(alu_size_src), entry.result, alu_const[1]);
      entry.sel_src  = alu_sel_src;
      entry.size_src = alu_size_src;

      #1;
      if (expected.size() == ALU_LATENCY) begin
        head = expected.pop_front();
        alu_checks++;
        for (int p = 0; p < PIPE_COUNT; p++) begin
          if (alu_result[p] !== head.result[p]) begin
            report_error($sformatf("alu P%0d: %h exp %h", p, alu_result[p], head.result[p]));
          end
        end
        if (alu_select !== head.select) begin
          report_error($sformatf(
                       "alu select src %0d: %h exp %h", head.sel_src, alu_select, head.select));
        end
        if (alu_size !== head.size) begin
          report_error($sformatf("alu size src %0d: %h exp %h", head.size_src, alu_size, head.size
                       ));
        end
        alu_sel_seen[head.sel_src]++;
        alu_size_seen[head.size_src]++;
        if (head.sel_src == 3'd4) alu_ite_seen[0][head.result[0]!=0]++;
        if (head.size_src == 3'd4) alu_ite_seen[1][head.result[0]!=0]++;
      end
      expected.push_back(entry);
    end
    unit_done[UNIT_ALU] = 1'b1;
  endtask

  // ===========================================================================
  // Coverage holes
  // ===========================================================================
  function automatic int coverage_holes();
    int holes;
    holes = 0;
    for (int k = 0; k < FIELD_COUNT; k++) begin
      for (int c = 0; c < EXT_COMBOS; c++) begin
        if (ext_combo_seen[k][c] != 1) holes++;
      end
    end
    if (ext_touch_seen[0] == 0 || ext_touch_seen[1] == 0 || ext_disabled_seen == 0) holes++;
    for (int code = 1; code < STRIDE_CODES; code++) begin
      for (int c = 0; c < EXT_COMBOS; c++) begin
        if (ext_gather_seen[code][c] != 1) holes++;
      end
      for (int k = 0; k < FIELD_COUNT; k++) begin
        if (ext_gather_field_seen[code][k] == 0) holes++;
      end
    end
    if (ext_gather_past_seen == 0 || ext_gather_disabled_seen == 0) holes++;
    for (int b = 0; b < CTZ_BINS; b++) begin
      if (alu_ctz_seen[b] == 0) holes++;
    end
    if (loc_partial_seen == 0 || loc_none_seen == 0 || loc_full_seen == 0) holes++;
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int c = 0; c < OPCODE_CODES; c++) begin
        for (int i = 0; i < OP_COUNT; i++) begin
          if (alu_op_seen[p][i][c] == 0) holes++;
        end
      end
      for (int c = 0; c < OPND_CODES; c++) begin
        for (int i = 0; i < OPND_COUNT; i++) begin
          if (alu_opnd_seen[p][i][c] == 0) holes++;
        end
      end
    end
    for (int c = 0; c < RES_CODES; c++) begin
      if (alu_sel_seen[c] == 0 || alu_size_seen[c] == 0) holes++;
    end
    for (int s = 0; s < 2; s++) begin
      if (alu_ite_seen[s][0] == 0 || alu_ite_seen[s][1] == 0) holes++;
    end
    for (int c = 0; c < OPCODE_CODES; c++) begin
      for (int x = 0; x < CORNER_COUNT; x++) begin
        for (int y = 0; y < CORNER_COUNT; y++) begin
          if (alu_corner_seen[c][x][y] == 0) holes++;
        end
      end
    end
    return holes;
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    int holes;
    seed = plusarg_seed();
    for (int u = 0; u < UNIT_COUNT; u++) begin
      rng_state[u] = {32'(seed), 32'(u)} ^ 64'h9E37_79B9_7F4A_7C15;
    end
    errors    = 0;
    unit_done = '0;
    $display("tb_nwl_extalu: seed %0d", seed);

    fork
      run_loc();
      run_ext();
      run_alu();
    join

    holes = coverage_holes();
    $display("checks: loc %0d, ext %0d (x%0d fields), alu %0d", loc_checks, ext_checks,
             FIELD_COUNT, alu_checks);
    $display("ext: touch %0d, no touch %0d, disabled %0d", ext_touch_seen[1], ext_touch_seen[0],
             ext_disabled_seen);
    $display("ext: strided past bit 511 %0d, strided disabled %0d", ext_gather_past_seen,
             ext_gather_disabled_seen);
    $display("alu: CTZ 0 %0d, 1 to 14 %0d, 15 to 31 %0d, 32 %0d", alu_ctz_seen[0], alu_ctz_seen[1],
             alu_ctz_seen[2], alu_ctz_seen[3]);
    $display("alu: ITE select P1 %0d P2 %0d, ITE size P1 %0d P2 %0d", alu_ite_seen[0][1],
             alu_ite_seen[0][0], alu_ite_seen[1][1], alu_ite_seen[1][0]);
    if (errors != 0 || holes != 0 || unit_done != '1) begin
      $display("TEST FAILED: %0d mismatches, %0d coverage holes", errors, holes);
      $fatal(1, "tb_nwl_extalu failed");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #2_000_000;
    $display("TEST FAILED: watchdog, units done %b", unit_done);
    $fatal(1, "tb_nwl_extalu timed out");
  end

endmodule
