// =============================================================================
// tb_nwl_check.sv : Unit testbench for the shadow bank check
// =============================================================================

module tb_nwl_check;
  import nwl_pkg::*;
  import nwl_tb_unit_pkg::*;
  import nwl_tb_secded_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int RANDOM_PASS = 24;
  localparam int RULE_REPEAT = 6;
  localparam int RANDOM_MIXED = 60;
  localparam int ECC_REPEAT = 4;
  localparam int ERROR_LIMIT = 20;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int INJECTED_COUNT = 8;
  localparam int RULES_INJECTED[INJECTED_COUNT] = '{1, 2, 3, 4, 5, 6, 7, 9};

  localparam int TC_ENTRY_BITS = $bits(nwl_tc_entry_t);
  localparam int PORT_ENTRY_BITS = $bits(nwl_port_entry_t);
  localparam int RECORD_BYTES = TBL_DATA_BITS / 8;
  localparam int IMAGE_BYTES = CHECK_ENTRIES * RECORD_BYTES;
  localparam int TABLE_READS = STEP_COUNT * (UC_DEPTH + TC_ENTRIES);

  // zlib.crc32(bytes(28032)) in Python 3, the CRC of an all-zero image
  localparam logic [31:0] ZERO_IMAGE_CRC = 32'h48B1_A3C7;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                                clk;
  logic                                                rst_n;
  logic                                                start;
  logic                                                bank;
  nwl_port_entry_t [   BANK_COUNT-1:0][PORT_COUNT-1:0] port_table;
  logic            [   BANK_COUNT-1:0]                 bank_in_use;
  nwl_tbl_req_t                                        tbl_req;
  logic            [TBL_DATA_BITS-1:0]                 tbl_rdata;
  nwl_ecc_evt_t                                        tbl_ecc;
  logic                                                busy;
  logic                                                finish;
  nwl_check_res_t                                      finish_result;
  logic                                                done;
  nwl_check_res_t                                      result;

  nwl_check u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_bank         (bank),
      .i_port_table   (port_table),
      .i_bank_in_use  (bank_in_use),
      .o_tbl_req      (tbl_req),
      .i_tbl_rdata    (tbl_rdata),
      .i_tbl_ecc      (tbl_ecc),
      .o_busy         (busy),
      .o_finish       (finish),
      .o_finish_result(finish_result),
      .o_done         (done),
      .o_result       (result)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Tables behind the read latency
  // ===========================================================================
  // The transition entries are behavioural. The microcode words sit in one
  // nwl_ucode per step behind a request register, as in nwl_stage, so that
  // stored bits can be flipped through the RAM backdoor.
  logic [       UC_BITS-1:0]                    uc_mem     [BANK_COUNT][STEP_COUNT][  UC_DEPTH];
  logic [ TC_ENTRY_BITS-1:0]                    tc_mem     [BANK_COUNT][STEP_COUNT][TC_ENTRIES];

  logic [TBL_RD_LATENCY-1:0]                    pipe_valid;
  logic [TBL_RD_LATENCY-1:0][TBL_DATA_BITS-1:0] pipe_data;

  function automatic logic [TBL_DATA_BITS-1:0] table_read(input nwl_tbl_req_t req);
    int step_index;
    int entry_index;
    step_index  = int'(req.step);
    entry_index = int'(req.index);
    if (step_index >= STEP_COUNT) begin
      return '0;
    end
    if ((req.table_id == TBL_TCAM) && (entry_index < TC_ENTRIES)) begin
      return TBL_DATA_BITS'(tc_mem[req.bank][step_index][entry_index]);
    end
    return '0;
  endfunction

  always @(posedge clk) begin
    pipe_valid[0] <= tbl_req.valid && rst_n;
    pipe_data[0]  <= tbl_req.valid ? table_read(tbl_req) : '0;
    for (int stage = 1; stage < TBL_RD_LATENCY; stage++) begin
      pipe_valid[stage] <= pipe_valid[stage-1];
      pipe_data[stage]  <= pipe_data[stage-1];
    end
  end

  // Word loads from the testbench, one index of every step per cycle
  logic                                                load_en;
  logic                                                load_bank;
  logic         [UC_INDEX_BITS-1:0]                    load_index;

  logic         [   STEP_COUNT-1:0]                    uc_en_r;
  logic                                                uc_write_r;
  logic                                                uc_bank_r;
  logic         [UC_INDEX_BITS-1:0]                    uc_index_r;
  logic         [   STEP_COUNT-1:0][TBL_DATA_BITS-1:0] uc_wdata_r;
  logic         [   STEP_COUNT-1:0][TBL_DATA_BITS-1:0] uc_rdata;
  nwl_ecc_evt_t [   STEP_COUNT-1:0]                    uc_ecc;

  always @(posedge clk) begin
    for (int step = 0; step < STEP_COUNT; step++) begin
      uc_en_r[step] <= load_en || (tbl_req.valid && (tbl_req.table_id == TBL_UCODE)
          && (int'(tbl_req.step) == step));
      uc_wdata_r[step] <= TBL_DATA_BITS'(uc_mem[load_bank][step][load_index]);
    end
    uc_write_r <= load_en;
    uc_bank_r  <= load_en ? load_bank : tbl_req.bank;
    uc_index_r <= load_en ? load_index : tbl_req.index[UC_INDEX_BITS-1:0];
  end

  // Flip requests, taken by the step named in flip_step
  int flip_step;
  int flip_bank;
  int flip_engine;
  int flip_index;
  int flip_bit;
  int flip_count;

  for (genvar step = 0; step < STEP_COUNT; step++) begin : g_step
    nwl_ucode u_ucode (
        .i_clk                 (clk),
        .i_rst_n               (rst_n),
        .i_cfg_en              (uc_en_r[step]),
        .i_cfg_write           (uc_write_r),
        .i_cfg_bank            (uc_bank_r),
        .i_cfg_index           (uc_index_r),
        .i_cfg_wdata           (uc_wdata_r[step]),
        .o_cfg_rdata           (uc_rdata[step]),
        .o_cfg_ecc             (uc_ecc[step]),
        .i_rd_en               ('0),
        .i_rd_bank             ('0),
        .i_rd_index            ('0),
        .o_rd_word             (),
        .o_rd_ecc_uncorrectable(),
        .o_ecc_evt             ()
    );

    always @(flip_count) begin
      if (flip_step == step) begin
        case ({
          flip_bank[0], flip_engine[0]
        })
          2'b00:   u_ucode.g_bank[0].g_engine[0].u_ram.backdoor_flip(flip_index, flip_bit);
          2'b01:   u_ucode.g_bank[0].g_engine[1].u_ram.backdoor_flip(flip_index, flip_bit);
          2'b10:   u_ucode.g_bank[1].g_engine[0].u_ram.backdoor_flip(flip_index, flip_bit);
          default: u_ucode.g_bank[1].g_engine[1].u_ram.backdoor_flip(flip_index, flip_bit);
        endcase
      end
    end
  end

  always_comb begin
    tbl_rdata = pipe_valid[TBL_RD_LATENCY-1] ? pipe_data[TBL_RD_LATENCY-1] : '0;
    tbl_ecc   = '0;
    for (int step = 0; step < STEP_COUNT; step++) begin
      tbl_rdata = tbl_rdata | uc_rdata[step];
      tbl_ecc   = tbl_ecc | uc_ecc[step];
    end
  end

  // Stored bits flipped since the last load, applied after every load
  typedef struct {
    int bank;
    int step;
    int engine;
    int index;
    int bit_index;
  } flip_t;

  flip_t flips[$];

  // Word as the check reads it: engine 0's copy, decoded
  function automatic logic [UC_BITS-1:0] seen_word(input int check_bank, input int step,
                                                   input int index, output bit uncorrectable);
    logic [UC_STORE_BITS-1:0] stored;
    logic [      UC_BITS-1:0] word;
    bit                       flipped;
    int                       chunk;
    uncorrectable = 0;
    flipped = 0;
    stored = store_word(uc_mem[check_bank][step][index]);
    foreach (flips[n]) begin
      if (flips[n].bank == check_bank && flips[n].step == step && flips[n].engine == 0
          && flips[n].index == index) begin
        stored[flips[n].bit_index] = ~stored[flips[n].bit_index];
        flipped = 1;
      end
    end
    if (!flipped) return uc_mem[check_bank][step][index];
    uncorrectable = read_word(stored, word, chunk) == SECDED_UNCORRECTABLE;
    return word;
  endfunction

  function automatic logic [UC_BITS-1:0] seen_data(input int check_bank, input int step,
                                                   input int index);
    bit uncorrectable;
    return seen_word(check_bank, step, index, uncorrectable);
  endfunction

  // Writes every word of both banks, then flips the listed bits. A flip
  // must land after the write of its word, so the loads drain first.
  task automatic load_words();
    for (int load = 0; load < BANK_COUNT * UC_DEPTH; load++) begin
      @(negedge clk);
      load_en    = 1'b1;
      load_bank  = 1'(load / UC_DEPTH);
      load_index = UC_INDEX_BITS'(load % UC_DEPTH);
    end
    @(negedge clk);
    load_en = 1'b0;
    repeat (3) @(negedge clk);
    foreach (flips[n]) begin
      flip_step   = flips[n].step;
      flip_bank   = flips[n].bank;
      flip_engine = flips[n].engine;
      flip_index  = flips[n].index;
      flip_bit    = flips[n].bit_index;
      flip_count++;
      #1;
    end
  endtask

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  longint cycle;
  int     errors;
  int     checks_run;
  string  scenario;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog at cycle %0d in %s", cycle, scenario);
      $display("TEST FAILED: watchdog");
      $fatal(1, "tb_nwl_check watchdog");
    end
  end

  function automatic void fail(input string msg);
    count_error(errors, ERROR_LIMIT, $sformatf("ERROR cycle %0d [%s]: %s", cycle, scenario, msg));
  endfunction

  // ===========================================================================
  // Reference: image, CRC and rules of the Programming Reference, section 8
  // ===========================================================================
  typedef struct {
    logic [31:0] crc;
    bit          pass;
    int          rule;
    int          step;
    int          index;
  } ref_result_t;

  function automatic int field_of(input logic [UC_BITS-1:0] bits, input int lsb, input int width);
    /*verilator no_inline_task*/
    int value;
    value = 0;
    for (int i = 0; i < width; i++) begin
      value = value | (int'(bits[lsb+i]) << i);
    end
    return value;
  endfunction

  // Entry n of the image as its 384 record bits
  function automatic logic [TBL_DATA_BITS-1:0] image_entry(input int check_bank, input int n);
    int position;
    if (n < PORT_COUNT) begin
      return TBL_DATA_BITS'(port_table[check_bank][n]);
    end
    position = n - PORT_COUNT;
    if ((position % (UC_DEPTH + TC_ENTRIES)) < UC_DEPTH) begin
      return seen_data(check_bank, position / (UC_DEPTH + TC_ENTRIES),
                       position % (UC_DEPTH + TC_ENTRIES));
    end
    return TBL_DATA_BITS'(tc_mem[check_bank][position/(UC_DEPTH+TC_ENTRIES)]
                          [position%(UC_DEPTH+TC_ENTRIES)-UC_DEPTH]);
  endfunction

  // Bytewise CRC-32, reflected, polynomial 0x04C11DB7
  function automatic logic [31:0] image_crc(input int check_bank);
    logic [31:0] crc;
    logic [TBL_DATA_BITS-1:0] record;
    crc = 32'hFFFF_FFFF;
    for (int n = 0; n < CHECK_ENTRIES; n++) begin
      record = image_entry(check_bank, n);
      for (int byte_index = 0; byte_index < RECORD_BYTES; byte_index++) begin
        crc = crc ^ 32'(record[8*byte_index+:8]);
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
        end
      end
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // Word fields by bit position, Programming Reference, section 3
  function automatic bit word_valid(input logic [UC_BITS-1:0] word);
    return word[0];
  endfunction

  function automatic int word_type(input logic [UC_BITS-1:0] word);
    return field_of(word, 1, 8);
  endfunction

  // Lowest failing rule of 2 to 6 and 9 of a valid word, 0 when none
  function automatic int word_rule(input logic [UC_BITS-1:0] word);
    /*verilator no_inline_task*/
    bit extract;
    bit copy_rule;
    bit key_rule;
    bit opcode;
    bit source;
    bit stride_rule;
    int stride;
    int stride_field;
    extract = 0;
    stride_rule = 0;
    copy_rule = 0;
    key_rule = 0;
    opcode = 0;
    source = 0;
    for (int k = 0; k < 8; k++) begin
      int base;
      base = 23 + 16 * k;
      if (word[base] && (field_of(
              word, base + 2, 9
          ) + field_of(
              word, base + 11, 5
          ) + 1 > 512)) begin
        extract = 1;
      end
    end
    for (int w = 0; w < 4; w++) begin
      int base;
      int src;
      int key_off;
      int count_m1;
      base = 259 + 18 * w;
      src = field_of(word, base + 2, 6);
      key_off = field_of(word, base + 8, 6);
      count_m1 = field_of(word, base + 14, 4);
      if (word[base]) begin
        if (word[base+1]) begin
          if (src + count_m1 + 1 > 64) copy_rule = 1;
          if (key_off + count_m1 + 1 > 64) key_rule = 1;
        end else begin
          if (key_off + (count_m1 % 4) + 1 > 64) key_rule = 1;
          if (src > 14) source = 1;
        end
      end
    end
    for (int p = 0; p < 3; p++) begin
      for (int i = 1; i <= 4; i++) begin
        if (field_of(word, 151 + 36 * p + 20 + 4 * (i - 1), 4) >= 13) opcode = 1;
      end
    end
    if (field_of(word, 17, 3) >= 5 || field_of(word, 20, 3) >= 5) source = 1;
    stride = field_of(word, 382, 2);
    stride_field = field_of(word, 379, 3);
    if (stride != 0) begin
      int base;
      base = 23 + 16 * stride_field;
      if (!word[base]) stride_rule = 1;
      if (field_of(word, base + 2, 9) + 8 * (1 << stride) * field_of(word, base + 11, 5) > 511) begin
        stride_rule = 1;
      end
    end
    if (extract) return 2;
    if (copy_rule) return 3;
    if (key_rule) return 4;
    if (opcode) return 5;
    if (source) return 6;
    if (stride_rule) return 9;
    return 0;
  endfunction

  // Transition entry fields, Programming Reference, section 4
  function automatic bit tran_valid(input logic [TC_ENTRY_BITS-1:0] entry);
    return entry[0];
  endfunction

  function automatic int tran_action(input logic [TC_ENTRY_BITS-1:0] entry);
    return int'(entry[2:1]);
  endfunction

  function automatic int tran_next(input logic [TC_ENTRY_BITS-1:0] entry);
    return int'(entry[6:3]);
  endfunction

  function automatic int tran_type_value(input logic [TC_ENTRY_BITS-1:0] entry);
    return int'(entry[46:39]);
  endfunction

  function automatic int tran_type_mask(input logic [TC_ENTRY_BITS-1:0] entry);
    return int'(entry[86:79]);
  endfunction

  // Reachable set of every step
  function automatic void reach_sets(input int check_bank, output bit [15:0] sets[STEP_COUNT]);
    for (int s = 0; s < STEP_COUNT; s++) begin
      sets[s] = '0;
    end
    for (int p = 0; p < PORT_COUNT; p++) begin
      logic [PORT_ENTRY_BITS-1:0] entry;
      entry = port_table[check_bank][p];
      if (entry[0]) sets[0][int'(entry[4:1])] = 1'b1;
    end
    for (int s = 0; s + 1 < STEP_COUNT; s++) begin
      for (int e = 0; e < TC_ENTRIES; e++) begin
        logic [TC_ENTRY_BITS-1:0] entry;
        bit match;
        entry = tc_mem[check_bank][s][e];
        match = 0;
        for (int i = 0; i < UC_DEPTH; i++) begin
          logic [UC_BITS-1:0] word;
          bit                 uncorrectable;
          word = seen_word(check_bank, s, i, uncorrectable);
          if (sets[s][i] && !uncorrectable && word_valid(
                  word
              ) && (((word_type(
                  word
              ) ^ tran_type_value(
                  entry
              )) & tran_type_mask(
                  entry
              )) == 0)) begin
            match = 1;
          end
        end
        if (tran_valid(entry) && tran_action(entry) == 0 && match) begin
          sets[s+1][tran_next(entry)] = 1'b1;
        end
      end
    end
  endfunction

  function automatic ref_result_t reference(input int check_bank);
    ref_result_t out;
    bit [15:0] sets[STEP_COUNT];
    out.crc   = image_crc(check_bank);
    out.pass  = 1;
    out.rule  = 0;
    out.step  = 0;
    out.index = 0;
    reach_sets(check_bank, sets);
    for (int s = 0; s < STEP_COUNT; s++) begin
      for (int i = 0; i < UC_DEPTH; i++) begin
        int rule;
        logic [UC_BITS-1:0] word;
        bit uncorrectable;
        word = seen_word(check_bank, s, i, uncorrectable);
        if (uncorrectable) begin
          rule = 8;
        end else begin
          rule = word_valid(word) ? word_rule(word) : (sets[s][i] ? 1 : 0);
        end
        if (rule != 0) begin
          out.pass  = 0;
          out.rule  = rule;
          out.step  = s;
          out.index = i;
          return out;
        end
      end
      for (int e = 0; e < TC_ENTRIES; e++) begin
        if (tran_valid(
                tc_mem[check_bank][s][e]
            ) && tran_action(
                tc_mem[check_bank][s][e]
            ) == 3) begin
          out.pass  = 0;
          out.rule  = 7;
          out.step  = s;
          out.index = e;
          return out;
        end
      end
    end
    return out;
  endfunction

  // ===========================================================================
  // Image builders
  // ===========================================================================
  function automatic logic [UC_BITS-1:0] random_bits();
    /*verilator no_inline_task*/
    return UC_BITS'(random_words(UC_BITS / 32));
  endfunction

  // A valid word that breaks no rule, with every other field random
  function automatic nwl_uc_word_t legal_word(input int hdr_type);
    /*verilator no_inline_task*/
    nwl_uc_word_t word;
    word = nwl_uc_word_t'(random_bits());
    word.ctrl.valid = 1'b1;
    word.ctrl.hdr_type = TYPE_BITS'(hdr_type);
    word.ctrl.sel_src = 3'($urandom_range(0, 4));
    word.ctrl.size_src = 3'($urandom_range(0, 4));
    for (int k = 0; k < FIELD_COUNT; k++) begin
      int width;
      width = $urandom_range(1, 32);
      word.ext[k].width_m1 = WIDTH_BITS'(width - 1);
      word.ext[k].bit_off = BIT_OFF_BITS'($urandom_range(0, 512 - width));
    end
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int o = 0; o < OP_COUNT; o++) begin
        word.pipe[p].op[o] = 4'($urandom_range(0, 12));
      end
    end

    // Half the words stride an enabled field whose last gathered bit is in
    // the region, the others keep a random stride_field with stride 0
    word.stride = 2'd0;
    if ($urandom_range(0, 1) == 0) begin
      int k;
      int code;
      int width;
      k = $urandom_range(0, FIELD_COUNT - 1);
      code = $urandom_range(1, 3);
      width = $urandom_range(1, (511 / (8 << code)) + 1);
      word.stride = 2'(code);
      word.stride_field = 3'(k);
      word.ext[k].en = 1'b1;
      word.ext[k].width_m1 = WIDTH_BITS'(width - 1);
      word.ext[k].bit_off = BIT_OFF_BITS'($urandom_range(0, 511 - (8 << code) * (width - 1)));
    end
    for (int w = 0; w < KW_COUNT; w++) begin
      int count;
      if (word.kw[w].copy) begin
        count = $urandom_range(1, 16);
        word.kw[w].count_m1 = KW_COUNT_BITS'(count - 1);
        word.kw[w].src = KW_SRC_BITS'($urandom_range(0, 64 - count));
      end else begin
        count = int'(word.kw[w].count_m1[1:0]) + 1;
        word.kw[w].src = KW_SRC_BITS'($urandom_range(0, 14));
      end
      word.kw[w].key_off = KEY_OFF_BITS'($urandom_range(0, 64 - count));
    end
    return word;
  endfunction

  function automatic logic [TC_ENTRY_BITS-1:0] random_tran(input int valid_pct);
    /*verilator no_inline_task*/
    nwl_tc_entry_t entry;
    logic [UC_BITS-1:0] bits;
    bits  = random_bits();
    entry = nwl_tc_entry_t'(bits[TC_ENTRY_BITS-1:0]);
    if ($urandom_range(0, 99) >= valid_pct) begin
      entry.valid = 1'b0;
      return entry;
    end
    entry.valid = 1'b1;
    entry.action = ($urandom_range(0, 1) == 0) ? 2'(ACT_CONTINUE) : 2'($urandom_range(0, 2));
    entry.value[SELECT_BITS+:TYPE_BITS] = TYPE_BITS'($urandom_range(0, 7));
    case ($urandom_range(
        0, 4
    ))
      0: entry.mask[SELECT_BITS+:TYPE_BITS] = 8'hFF;
      1: entry.mask[SELECT_BITS+:TYPE_BITS] = 8'hFE;
      2: entry.mask[SELECT_BITS+:TYPE_BITS] = 8'hFC;
      3: entry.mask[SELECT_BITS+:TYPE_BITS] = 8'h00;
      default: entry.mask[SELECT_BITS+:TYPE_BITS] = 8'($urandom());
    endcase
    return entry;
  endfunction

  function automatic void clear_bank(input int fill_bank);
    for (int p = 0; p < PORT_COUNT; p++) begin
      port_table[fill_bank][p] = '0;
    end
    for (int s = 0; s < STEP_COUNT; s++) begin
      for (int i = 0; i < UC_DEPTH; i++) begin
        uc_mem[fill_bank][s][i] = '0;
      end
      for (int e = 0; e < TC_ENTRIES; e++) begin
        tc_mem[fill_bank][s][e] = '0;
      end
    end
  endfunction

  // Every word valid with all fields zero, no port, no transition
  function automatic void plain_bank(input int fill_bank);
    nwl_uc_word_t word;
    clear_bank(fill_bank);
    word = '0;
    word.ctrl.valid = 1'b1;
    for (int s = 0; s < STEP_COUNT; s++) begin
      for (int i = 0; i < UC_DEPTH; i++) begin
        uc_mem[fill_bank][s][i] = word;
      end
    end
  endfunction

  // Random image that passes: random words, garbage in invalid ones, and
  // every word that the reachable sets hold made valid, step by step
  function automatic void passing_bank(input int fill_bank);
    bit [15:0] sets[STEP_COUNT];
    for (int p = 0; p < PORT_COUNT; p++) begin
      port_table[fill_bank][p] = nwl_port_entry_t'($urandom());
    end
    port_table[fill_bank][$urandom_range(0, PORT_COUNT-1)].valid = 1'b1;
    for (int s = 0; s < STEP_COUNT; s++) begin
      for (int i = 0; i < UC_DEPTH; i++) begin
        if ($urandom_range(0, 3) == 0) begin
          uc_mem[fill_bank][s][i] = random_bits() & ~UC_BITS'(1);
        end else begin
          uc_mem[fill_bank][s][i] = legal_word($urandom_range(0, 7));
        end
      end
      for (int e = 0; e < TC_ENTRIES; e++) begin
        tc_mem[fill_bank][s][e] = random_tran(60);
      end
    end
    for (int s = 0; s < STEP_COUNT; s++) begin
      reach_sets(fill_bank, sets);
      for (int i = 0; i < UC_DEPTH; i++) begin
        if (sets[s][i] && !word_valid(uc_mem[fill_bank][s][i])) begin
          uc_mem[fill_bank][s][i] = legal_word($urandom_range(0, 7));
        end
      end
    end
  endfunction

  function automatic int pick_valid_word(input int fill_bank, output int s, output int i);
    for (int tries = 0; tries < 1000; tries++) begin
      s = $urandom_range(0, STEP_COUNT - 1);
      i = $urandom_range(0, UC_DEPTH - 1);
      if (word_valid(uc_mem[fill_bank][s][i])) return 1;
    end
    return 0;
  endfunction

  // Breaks one rule at one entry of a passing image and returns its place
  function automatic bit inject(input int fill_bank, input int rule, output int s, output int i);
    nwl_uc_word_t word;
    bit [15:0] sets[STEP_COUNT];
    int w;
    int count;
    if (rule == 1) begin
      reach_sets(fill_bank, sets);
      for (int tries = 0; tries < 1000; tries++) begin
        s = $urandom_range(0, STEP_COUNT - 1);
        i = $urandom_range(0, UC_DEPTH - 1);
        if (sets[s][i]) begin
          uc_mem[fill_bank][s][i][0] = 1'b0;
          return 1;
        end
      end
      return 0;
    end
    if (rule == 7) begin
      s = $urandom_range(0, STEP_COUNT - 1);
      i = $urandom_range(0, TC_ENTRIES - 1);
      tc_mem[fill_bank][s][i][0] = 1'b1;
      tc_mem[fill_bank][s][i][2:1] = 2'd3;
      return 1;
    end
    if (pick_valid_word(fill_bank, s, i) == 0) return 0;
    word = nwl_uc_word_t'(uc_mem[fill_bank][s][i]);
    w = $urandom_range(0, KW_COUNT - 1);
    case (rule)
      2: begin
        int k;
        int width;
        k = $urandom_range(0, FIELD_COUNT - 1);
        width = $urandom_range(2, 32);
        word.ext[k].en = 1'b1;
        word.ext[k].width_m1 = WIDTH_BITS'(width - 1);
        word.ext[k].bit_off = BIT_OFF_BITS'($urandom_range(513 - width, 511));
      end
      3: begin
        // A one-byte copy cannot pass byte 63, as src is six bits
        count = $urandom_range(2, 16);
        word.kw[w].en = 1'b1;
        word.kw[w].copy = 1'b1;
        word.kw[w].count_m1 = KW_COUNT_BITS'(count - 1);
        word.kw[w].src = KW_SRC_BITS'($urandom_range(65 - count, 63));
        word.kw[w].key_off = KEY_OFF_BITS'($urandom_range(0, 64 - count));
      end
      4: begin
        word.kw[w].en = 1'b1;
        if ($urandom_range(0, 1) == 0) begin
          count = $urandom_range(2, 16);
          word.kw[w].copy = 1'b1;
          word.kw[w].count_m1 = KW_COUNT_BITS'(count - 1);
          word.kw[w].src = KW_SRC_BITS'($urandom_range(0, 64 - count));
        end else begin
          count = $urandom_range(2, 4);
          word.kw[w].copy = 1'b0;
          word.kw[w].count_m1 = KW_COUNT_BITS'({2'($urandom()), 2'(count - 1)});
          word.kw[w].src = KW_SRC_BITS'($urandom_range(0, 14));
        end
        word.kw[w].key_off = KEY_OFF_BITS'($urandom_range(65 - count, 63));
      end
      5: begin
        word.pipe[$urandom_range(0, PIPE_COUNT-1)].op[$urandom_range(0, OP_COUNT-1)] =
            4'($urandom_range(13, 15));
      end
      9: begin
        // A stride on a disabled field, or a last gathered bit past 511
        int k;
        int code;
        k = $urandom_range(0, FIELD_COUNT - 1);
        code = $urandom_range(1, 3);
        word.stride = 2'(code);
        word.stride_field = 3'(k);
        if ($urandom_range(0, 1) == 0) begin
          word.ext[k].en = 1'b0;
        end else begin
          // Past bit 511 by stride, while the field itself ends in the region
          int width;
          int low;
          width = $urandom_range(2, 32);
          low = 512 - (8 << code) * (width - 1);
          if (low < 0) low = 0;
          word.ext[k].en = 1'b1;
          word.ext[k].width_m1 = WIDTH_BITS'(width - 1);
          word.ext[k].bit_off = BIT_OFF_BITS'($urandom_range(low, 512 - width));
        end
      end
      default: begin
        case ($urandom_range(
            0, 2
        ))
          0: word.ctrl.sel_src = 3'($urandom_range(5, 7));
          1: word.ctrl.size_src = 3'($urandom_range(5, 7));
          default: begin
            word.kw[w].en = 1'b1;
            word.kw[w].copy = 1'b0;
            word.kw[w].count_m1 = '0;
            word.kw[w].key_off = '0;
            word.kw[w].src = KW_SRC_BITS'($urandom_range(15, 63));
          end
        endcase
      end
    endcase
    uc_mem[fill_bank][s][i] = word;
    return 1;
  endfunction

  // ===========================================================================
  // Check runner
  // ===========================================================================
  // Inputs change at the falling edge and outputs are compared there, so a
  // cycle of the DUT is the time between two rising edges.
  logic           done_seen;
  nwl_check_res_t result_seen;

  function automatic nwl_check_res_t ref_to_res(input ref_result_t want, input int check_bank);
    /*verilator no_inline_task*/
    nwl_check_res_t res;
    res = '0;
    res.crc = want.crc;
    res.pass = want.pass;
    res.rule = RULE_BITS'(want.rule);
    res.step = STEP_BITS'(want.step);
    res.index = TC_INDEX_BITS'(want.index);
    res.bank = 1'(check_bank);
    return res;
  endfunction

  function automatic string res_text(input nwl_check_res_t res);
    return $sformatf(
        "crc %08x pass %0d rule %0d step %0d index %0d bank %0d",
        res.crc,
        res.pass,
        res.rule,
        res.step,
        res.index,
        res.bank
    );
  endfunction

  function automatic void random_in_use(input int check_bank);
    bank_in_use = BANK_COUNT'($urandom());
    bank_in_use[check_bank] = 1'b0;
  endfunction

  // Cycle outputs while idle
  task automatic idle_cycles(input int count);
    for (int c = 0; c < count; c++) begin
      @(negedge clk);
      start = 1'b0;
      bank_in_use = BANK_COUNT'($urandom());
      if (busy || finish || tbl_req.valid) begin
        fail($sformatf("idle: busy %0d finish %0d request %0d", busy, finish, tbl_req.valid));
      end
      if (done != done_seen || (done_seen && result != result_seen)) begin
        fail("idle: done or result changed");
      end
    end
  endtask

  // Expected order of the table reads
  function automatic bit expected_read(input int n, input nwl_tbl_req_t req);
    /*verilator no_inline_task*/
    int step_index;
    int position;
    step_index = n / (UC_DEPTH + TC_ENTRIES);
    position   = n % (UC_DEPTH + TC_ENTRIES);
    if (int'(req.step) != step_index) return 0;
    if (position < UC_DEPTH) begin
      return (req.table_id == TBL_UCODE) && (int'(req.index) == position);
    end
    return (req.table_id == TBL_TCAM) && (int'(req.index) == position - UC_DEPTH);
  endfunction

  // Runs one check from its start cycle T to cycle T + CHECK_CYCLES, or to
  // a reset after abort_after cycles when abort_after is positive. A chained
  // check starts in cycle T + CHECK_CYCLES of the one before.
  task automatic run_check(input int check_bank, input int abort_after, input bit chained,
                           input ref_result_t want);
    nwl_check_res_t want_res;
    int             reads;
    int             finishes;
    want_res = ref_to_res(want, check_bank);
    reads = 0;
    finishes = 0;

    // Cycle T
    if (!chained) begin
      load_words();
      @(negedge clk);
    end
    start = 1'b1;
    bank  = 1'(check_bank);
    random_in_use(check_bank);
    if (busy) fail("start while busy");
    if (done != done_seen || (done_seen && result != result_seen)) begin
      fail("done or result changed before the start");
    end

    for (int c = 1; c <= CHECK_CYCLES; c++) begin
      @(negedge clk);
      start = 1'b0;
      bank  = 1'($urandom());
      random_in_use(check_bank);
      if (abort_after > 0 && c == abort_after) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        done_seen = 1'b0;
        result_seen = '0;
        if (busy || done || finish || tbl_req.valid || result != '0) begin
          fail("state left after a reset in mid-check");
        end
        idle_cycles(CHECK_CYCLES + 10);
        return;
      end

      if (c < CHECK_CYCLES) begin
        if (!busy) fail($sformatf("busy low at T+%0d", c));
        if (done) fail($sformatf("done high at T+%0d", c));
        if (finish != (c == CHECK_CYCLES - 1)) begin
          fail($sformatf("finish %0d at T+%0d", finish, c));
        end
      end else begin
        if (busy || finish) fail($sformatf("busy %0d finish %0d at T+%0d", busy, finish, c));
        if (!done) fail("done low at T+CHECK_CYCLES");
        if (result != want_res) begin
          fail($sformatf("result %s, expected %s", res_text(result), res_text(want_res)));
        end
      end

      if (finish) begin
        finishes++;
        if (finish_result != want_res) begin
          fail($sformatf(
               "finish result %s, expected %s", res_text(finish_result), res_text(want_res)));
        end
      end

      if (tbl_req.valid) begin
        if (tbl_req.write) fail("write request");
        if (int'(tbl_req.bank) != check_bank) fail("request to the wrong bank");
        if (!busy) fail("request while idle");
        if (reads >= TABLE_READS || !expected_read(reads, tbl_req)) begin
          fail($sformatf(
               "read %0d out of order: table %0d step %0d index %0d",
               reads,
               tbl_req.table_id,
               tbl_req.step,
               tbl_req.index
               ));
        end
        reads++;
      end
    end

    if (reads != TABLE_READS) fail($sformatf("%0d table reads, expected %0d", reads, TABLE_READS));
    if (finishes != 1) fail($sformatf("%0d finish pulses", finishes));
    done_seen   = done;
    result_seen = result;
    checks_run++;
  endtask

  // One process runs every check, so that its code exists once in the model
  bit job_pending;
  int job_bank;
  int job_rule;
  int job_step;
  int job_index;
  int job_abort;
  bit job_chained;

  initial begin
    ref_result_t want;
    job_pending = 0;
    forever begin
      wait (job_pending);
      want = reference(job_bank);
      if (job_rule >= 0 && (want.rule != job_rule
          || (job_rule != 0 && (want.step != job_step || want.index != job_index)))) begin
        fail($sformatf(
             "image not as intended: reference rule %0d step %0d index %0d",
             want.rule,
             want.step,
             want.index
             ));
      end
      run_check(job_bank, job_abort, job_chained, want);
      job_pending = 0;
    end
  end

  // Checks a bank against the reference, and the reference against the
  // rule, step and index the image was built for when want_rule is not -1
  task automatic check_job(input int check_bank, input string name, input int want_rule,
                           input int want_step, input int want_index, input int abort_after,
                           input bit chained);
    scenario = name;
    job_bank = check_bank;
    job_rule = want_rule;
    job_step = want_step;
    job_index = want_index;
    job_abort = abort_after;
    job_chained = chained;
    job_pending = 1;
    wait (!job_pending);
  endtask

  task automatic check_bank(input int check_bank, input string name, input int want_rule,
                            input int want_step, input int want_index);
    check_job(check_bank, name, want_rule, want_step, want_index, 0, 0);
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  task automatic zero_image();
    ref_result_t want;
    clear_bank(1);
    want = reference(1);
    if (want.crc != ZERO_IMAGE_CRC) begin
      fail($sformatf("reference CRC %08x of the zero image, expected %08x", want.crc, ZERO_IMAGE_CRC
           ));
    end
    check_bank(1, "all-zero image", 0, 0, 0);
    if (result.crc != ZERO_IMAGE_CRC || !result.pass) begin
      fail($sformatf("zero image result %s", res_text(result)));
    end
  endtask

  task automatic random_passing();
    for (int n = 0; n < RANDOM_PASS; n++) begin
      int fill_bank;
      fill_bank = $urandom_range(0, 1);
      passing_bank(fill_bank);
      check_bank(fill_bank, $sformatf("passing image %0d", n), 0, 0, 0);
    end
  endtask

  task automatic each_rule_alone();
    for (int rule = 1; rule <= 9; rule++) begin
      if (rule == 8) continue;
      for (int n = 0; n < RULE_REPEAT; n++) begin
        int fill_bank;
        int s;
        int i;
        fill_bank = $urandom_range(0, 1);
        passing_bank(fill_bank);
        if (!inject(fill_bank, rule, s, i)) begin
          fail($sformatf("no place found for rule %0d", rule));
          continue;
        end
        check_bank(fill_bank, $sformatf("rule %0d alone, step %0d index %0d", rule, s, i), rule, s,
                   i);
      end
    end
  endtask

  // Two failures, where image order or rule number decides
  task automatic two_failures();
    nwl_uc_word_t word;

    // One word, COPY and OPCODE
    plain_bank(0);
    word = nwl_uc_word_t'(uc_mem[0][4][7]);
    word.pipe[2].op[3] = 4'd13;
    word.kw[1] = '{en: 1'b1, copy: 1'b1, src: 6'd60, key_off: 6'd0, count_m1: 4'd7};
    uc_mem[0][4][7] = word;
    check_bank(0, "COPY and OPCODE in one word", 3, 4, 7);

    // One word, EXTRACT and SOURCE
    plain_bank(1);
    word = nwl_uc_word_t'(uc_mem[1][0][0]);
    word.ctrl.size_src = 3'd6;
    word.ext[7] = '{en: 1'b1, look: 1'b1, bit_off: 9'd500, width_m1: 5'd15};
    uc_mem[1][0][0] = word;
    check_bank(1, "EXTRACT and SOURCE in one word", 2, 0, 0);

    // One value write, KEY and SOURCE
    plain_bank(0);
    word = nwl_uc_word_t'(uc_mem[0][9][3]);
    word.kw[3] = '{en: 1'b1, copy: 1'b0, src: 6'd40, key_off: 6'd63, count_m1: 4'd1};
    uc_mem[0][9][3] = word;
    check_bank(0, "KEY and SOURCE in one write", 4, 9, 3);

    // Two words of one step, the lower index first
    plain_bank(1);
    word = nwl_uc_word_t'(uc_mem[1][5][9]);
    word.ext[0] = '{en: 1'b1, look: 1'b0, bit_off: 9'd511, width_m1: 5'd1};
    uc_mem[1][5][9] = word;
    word = nwl_uc_word_t'(uc_mem[1][5][4]);
    word.ctrl.sel_src = 3'd7;
    uc_mem[1][5][4] = word;
    check_bank(1, "two words of one step", 6, 5, 4);

    // A word ahead of a transition entry of its own step
    plain_bank(0);
    tc_mem[0][3][0] = TC_ENTRY_BITS'(7);
    word = nwl_uc_word_t'(uc_mem[0][3][15]);
    word.pipe[0].op[0] = 4'd13;
    uc_mem[0][3][15] = word;
    check_bank(0, "word ahead of its step's entry", 5, 3, 15);

    // A transition entry ahead of a word of the next step
    plain_bank(1);
    tc_mem[1][3][31] = TC_ENTRY_BITS'(7);
    word = nwl_uc_word_t'(uc_mem[1][4][0]);
    word.ext[3] = '{en: 1'b1, look: 1'b0, bit_off: 9'd511, width_m1: 5'd31};
    uc_mem[1][4][0] = word;
    check_bank(1, "entry ahead of the next step's word", 7, 3, 31);

    // A transition entry ahead of a REACH failure it does not cause
    plain_bank(0);
    port_table[0][2] = '{start_offset: 8'd0, start_index: 4'd6, valid: 1'b1};
    tc_mem[0][0][20] = TC_ENTRY_BITS'(7);
    tc_mem[0][0][21] = tc_continue(8'h00, 8'h00, 4'd11);
    uc_mem[0][1][11] = '0;
    check_bank(0, "entry ahead of a REACH failure", 7, 0, 20);

    // Last entry of the image
    plain_bank(1);
    tc_mem[1][11][31] = TC_ENTRY_BITS'(7);
    check_bank(1, "last entry of the image", 7, 11, 31);
  endtask

  function automatic logic [TC_ENTRY_BITS-1:0] tc_continue(
      input logic [7:0] type_value, input logic [7:0] type_mask, input logic [3:0] next_index);
    /*verilator no_inline_task*/
    nwl_tc_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.action = 2'(ACT_CONTINUE);
    entry.next_index = next_index;
    entry.value = {type_value, 32'($urandom())};
    entry.mask = {type_mask, 32'hFFFF_FFFF};
    return entry;
  endfunction

  // Reachability through masked type parts and other actions. Port 1 starts
  // at word 2 of step 0, of type 0x11, and word 5 of step 1 is invalid.
  task automatic reach_base(input int fill_bank);
    nwl_uc_word_t word;
    plain_bank(fill_bank);
    port_table[fill_bank][1] = '{start_offset: 8'd14, start_index: 4'd2, valid: 1'b1};
    word = nwl_uc_word_t'(uc_mem[fill_bank][0][2]);
    word.ctrl.hdr_type = 8'h11;
    uc_mem[fill_bank][0][2] = word;
    word = nwl_uc_word_t'(uc_mem[fill_bank][0][7]);
    word.ctrl.hdr_type = 8'h20;
    uc_mem[fill_bank][0][7] = word;
    uc_mem[fill_bank][1][5] = '0;
  endtask

  task automatic reachability();
    nwl_tc_entry_t entry;

    reach_base(0);
    check_bank(0, "unreached invalid word", 0, 0, 0);

    reach_base(1);
    tc_mem[1][0][3] = tc_continue(8'h10, 8'hFE, 4'd5);
    check_bank(1, "type 0x11 under 0x10/0xFE", 1, 1, 5);

    reach_base(0);
    tc_mem[0][0][3] = tc_continue(8'h10, 8'hFF, 4'd5);
    check_bank(0, "type 0x11 against 0x10/0xFF", 0, 0, 0);

    reach_base(1);
    tc_mem[1][0][9] = tc_continue(8'h5A, 8'h00, 4'd5);
    check_bank(1, "type not compared", 1, 1, 5);

    reach_base(0);
    tc_mem[0][0][3] = tc_continue(8'h20, 8'hFF, 4'd5);
    check_bank(0, "type of an unreached valid word", 0, 0, 0);

    reach_base(1);
    entry = nwl_tc_entry_t'(tc_continue(8'h11, 8'hFF, 4'd5));
    entry.action = 2'(ACT_DONE);
    tc_mem[1][0][3] = entry;
    check_bank(1, "DONE reaches nothing", 0, 0, 0);

    reach_base(0);
    entry = nwl_tc_entry_t'(tc_continue(8'h11, 8'hFF, 4'd5));
    entry.action = 2'(ACT_REJECT);
    tc_mem[0][0][3] = entry;
    check_bank(0, "REJECT reaches nothing", 0, 0, 0);

    reach_base(1);
    entry = nwl_tc_entry_t'(tc_continue(8'h11, 8'hFF, 4'd5));
    entry.action = 2'd3;
    tc_mem[1][0][3] = entry;
    check_bank(1, "illegal action reaches nothing", 7, 0, 3);

    reach_base(0);
    entry = nwl_tc_entry_t'(tc_continue(8'h11, 8'hFF, 4'd5));
    entry.valid = 1'b0;
    tc_mem[0][0][3] = entry;
    check_bank(0, "invalid entry reaches nothing", 0, 0, 0);

    // The select part is never compared
    reach_base(1);
    entry = nwl_tc_entry_t'(tc_continue(8'h11, 8'hFF, 4'd5));
    entry.value[SELECT_BITS-1:0] = 32'h0000_0800;
    entry.mask[SELECT_BITS-1:0] = 32'hFFFF_FFFF;
    tc_mem[1][0][30] = entry;
    check_bank(1, "select part not compared", 1, 1, 5);

    // Invalid port start entry
    reach_base(0);
    port_table[0][6] = '{start_offset: 8'd0, start_index: 4'd9, valid: 1'b0};
    uc_mem[0][0][9]  = '0;
    check_bank(0, "invalid port", 0, 0, 0);
    port_table[0][6].valid = 1'b1;
    check_bank(0, "valid port at an invalid word", 1, 0, 9);

    // A chain through every step, ending in a CONTINUE at step 11
    plain_bank(1);
    port_table[1][7] = '{start_offset: 8'd0, start_index: 4'd1, valid: 1'b1};
    for (int s = 0; s < STEP_COUNT; s++) begin
      tc_mem[1][s][s] = tc_continue(8'h00, 8'hFF, 4'((s + 2) % UC_DEPTH));
    end
    for (int s = 1; s < STEP_COUNT; s++) begin
      for (int i = 0; i < UC_DEPTH; i++) begin
        if (i != (s + 1) % UC_DEPTH) uc_mem[1][s][i] = '0;
      end
    end
    check_bank(1, "chain through twelve steps", 0, 0, 0);
    uc_mem[1][11][12] = '0;
    check_bank(1, "chain broken at step 11", 1, 11, 12);

    // The last entry of a step is the only way into the next step
    reach_base(0);
    tc_mem[0][0][31] = tc_continue(8'h11, 8'hFF, 4'd5);
    check_bank(0, "last entry of a step reaches", 1, 1, 5);

    // The set of a step holds the indices of all its CONTINUE entries
    plain_bank(0);
    port_table[0][0] = '{start_offset: 8'd0, start_index: 4'd0, valid: 1'b1};
    for (int e = 0; e < UC_DEPTH; e++) begin
      tc_mem[0][0][e+16] = tc_continue(8'h00, 8'hFF, 4'(e));
    end
    uc_mem[0][1][15] = '0;
    check_bank(0, "sixteen entries into step 1", 1, 1, 15);
  endtask

  // Copies and key writes at the last byte and one past it
  task automatic boundaries();
    nwl_uc_word_t word;
    plain_bank(0);
    word = nwl_uc_word_t'(uc_mem[0][6][6]);
    word.kw[0] = '{en: 1'b1, copy: 1'b1, src: 6'd60, key_off: 6'd0, count_m1: 4'd3};
    word.kw[1] = '{en: 1'b1, copy: 1'b1, src: 6'd48, key_off: 6'd48, count_m1: 4'd15};
    word.kw[2] = '{en: 1'b1, copy: 1'b0, src: 6'd14, key_off: 6'd60, count_m1: 4'd3};
    word.kw[3] = '{en: 1'b1, copy: 1'b0, src: 6'd0, key_off: 6'd62, count_m1: 4'b1101};
    word.ext[5] = '{en: 1'b1, look: 1'b0, bit_off: 9'd480, width_m1: 5'd31};
    uc_mem[0][6][6] = word;
    check_bank(0, "copy and writes ending at byte 63", 0, 0, 0);

    word.kw[0].src  = 6'd61;
    uc_mem[0][6][6] = word;
    check_bank(0, "copy ending at region byte 64", 3, 6, 6);

    word.kw[0].src = 6'd60;
    word.kw[0].key_off = 6'd61;
    uc_mem[0][6][6] = word;
    check_bank(0, "copy ending at key byte 64", 4, 6, 6);

    word.kw[0].key_off = 6'd0;
    word.kw[3].key_off = 6'd63;
    uc_mem[0][6][6] = word;
    check_bank(0, "value write ending at key byte 64", 4, 6, 6);

    word.kw[3].key_off = 6'd62;
    word.kw[2].src = 6'd15;
    uc_mem[0][6][6] = word;
    check_bank(0, "value source 15", 6, 6, 6);

    word.kw[2].src = 6'd14;
    word.ext[5].bit_off = 9'd481;
    uc_mem[0][6][6] = word;
    check_bank(0, "field ending at bit 512", 2, 6, 6);

    // The same copy in a disabled write or an invalid word passes
    word.ext[5].bit_off = 9'd480;
    word.kw[0].src = 6'd61;
    word.kw[0].en = 1'b0;
    uc_mem[0][6][6] = word;
    check_bank(0, "disabled copy past byte 63", 0, 0, 0);
    word.kw[0].en   = 1'b1;
    word.ctrl.valid = 1'b0;
    uc_mem[0][6][6] = word;
    check_bank(0, "invalid word with a copy past byte 63", 0, 0, 0);
  endtask

  // Rule 9 at its bounds, with CTZ legal and the rules that come first
  task automatic stride_rules();
    nwl_uc_word_t word;
    nwl_uc_word_t base;
    plain_bank(0);
    base = nwl_uc_word_t'(uc_mem[0][2][5]);

    word = base;
    word.pipe[1].op[2] = 4'd12;
    uc_mem[0][2][5] = word;
    check_bank(0, "CTZ opcode 12", 0, 0, 0);

    word = base;
    word.stride = 2'd1;
    word.stride_field = 3'd3;
    word.ext[3] = '{en: 1'b1, look: 1'b0, bit_off: 9'd15, width_m1: 5'd31};
    uc_mem[0][2][5] = word;
    check_bank(0, "stride 2 bytes, last bit 511", 0, 0, 0);
    word.ext[3].bit_off = 9'd16;
    uc_mem[0][2][5] = word;
    check_bank(0, "stride 2 bytes, last bit 512", 9, 2, 5);

    word.stride = 2'd2;
    word.ext[3] = '{en: 1'b1, look: 1'b1, bit_off: 9'd31, width_m1: 5'd15};
    uc_mem[0][2][5] = word;
    check_bank(0, "stride 4 bytes, last bit 511", 0, 0, 0);
    word.ext[3].bit_off = 9'd32;
    uc_mem[0][2][5] = word;
    check_bank(0, "stride 4 bytes, last bit 512", 9, 2, 5);

    word.stride = 2'd3;
    word.ext[3] = '{en: 1'b1, look: 1'b0, bit_off: 9'd63, width_m1: 5'd7};
    uc_mem[0][2][5] = word;
    check_bank(0, "stride 8 bytes, last bit 511", 0, 0, 0);
    word.ext[3].width_m1 = 5'd8;
    word.ext[3].bit_off  = 9'd0;
    uc_mem[0][2][5] = word;
    check_bank(0, "stride 8 bytes, nine elements", 9, 2, 5);

    // The enable decides, and stride 0 ignores stride_field
    word = base;
    word.stride = 2'd3;
    word.stride_field = 3'd6;
    uc_mem[0][2][5] = word;
    check_bank(0, "stride on a disabled field", 9, 2, 5);
    word.stride = 2'd0;
    uc_mem[0][2][5] = word;
    check_bank(0, "stride 0 naming a disabled field", 0, 0, 0);
    word.stride = 2'd1;
    word.stride_field = 3'd0;
    word.ext[0] = '{en: 1'b1, look: 1'b0, bit_off: 9'd0, width_m1: 5'd0};
    word.ext[6] = '{en: 1'b0, look: 1'b0, bit_off: 9'd500, width_m1: 5'd31};
    uc_mem[0][2][5] = word;
    check_bank(0, "stride on field 0, another field disabled past 511", 0, 0, 0);

    // Lower rules of the same word come first
    word = base;
    word.stride = 2'd1;
    word.stride_field = 3'd3;
    word.ext[3] = '{en: 1'b1, look: 1'b0, bit_off: 9'd500, width_m1: 5'd31};
    uc_mem[0][2][5] = word;
    check_bank(0, "EXTRACT and STRIDE in one field", 2, 2, 5);
    word.ext[3] = '{en: 1'b0, look: 1'b0, bit_off: 9'd0, width_m1: 5'd0};
    word.pipe[2].op[1] = 4'd15;
    uc_mem[0][2][5] = word;
    check_bank(0, "OPCODE and STRIDE in one word", 5, 2, 5);
    word.pipe[2].op[1] = 4'd0;
    word.ctrl.sel_src = 3'd5;
    uc_mem[0][2][5] = word;
    check_bank(0, "SOURCE and STRIDE in one word", 6, 2, 5);

    // Invalid words are not checked, and image order decides between words
    word.ctrl.sel_src = 3'd0;
    word.ctrl.valid = 1'b0;
    uc_mem[0][2][5] = word;
    check_bank(0, "invalid word with a stride on a disabled field", 0, 0, 0);
    word.ctrl.valid = 1'b1;
    uc_mem[0][2][5] = word;
    word = base;
    word.pipe[0].op[3] = 4'd14;
    uc_mem[0][2][9] = word;
    check_bank(0, "STRIDE at index 5 ahead of OPCODE at index 9", 9, 2, 5);
  endtask

  // Random images with a few random faults, against the reference only
  task automatic random_mixed();
    for (int n = 0; n < RANDOM_MIXED; n++) begin
      int fill_bank;
      int faults;
      fill_bank = $urandom_range(0, 1);
      passing_bank(fill_bank);
      faults = $urandom_range(0, 3);
      for (int f = 0; f < faults; f++) begin
        int s;
        int i;
        void'(inject(fill_bank, RULES_INJECTED[$urandom_range(0, INJECTED_COUNT - 1)], s,
                     i));
      end
      check_bank(fill_bank, $sformatf("mixed image %0d", n), -1, 0, 0);
    end
  endtask


  // ===========================================================================
  // Stored bit errors
  // ===========================================================================
  function automatic void add_flip(input int fill_bank, input int step, input int engine,
                                   input int index, input int bit_index);
    flip_t flip;
    flip = '{bank: fill_bank, step: step, engine: engine, index: index, bit_index: bit_index};
    flips.push_back(flip);
  endfunction

  // Two bits of one chunk, data or code bits, and the chunk
  function automatic int add_double(input int fill_bank, input int step, input int engine,
                                    input int index);
    int first;
    int second;
    int chunk;
    first  = $urandom_range(0, UC_STORE_BITS - 1);
    chunk  = first / CW_BITS;
    second = chunk * CW_BITS + ((first % CW_BITS) + $urandom_range(1, CW_BITS - 1)) % CW_BITS;
    add_flip(fill_bank, step, engine, index, first);
    add_flip(fill_bank, step, engine, index, second);
    return chunk;
  endfunction

  task automatic stored_errors();
    nwl_uc_word_t  word;
    nwl_tc_entry_t entry;
    int            fill_bank;
    int            s;
    int            i;
    int            chunk;

    for (int n = 0; n < ECC_REPEAT; n++) begin
      fill_bank = $urandom_range(0, 1);

      // A double error in a valid word fails ECC, the CRC takes the stored bits
      passing_bank(fill_bank);
      void'(pick_valid_word(fill_bank, s, i));
      void'(add_double(fill_bank, s, 0, i));
      check_bank(fill_bank, $sformatf("double error at step %0d index %0d", s, i), 8, s, i);
      flips.delete();

      // A single error is corrected, so the image passes with its clean CRC
      passing_bank(fill_bank);
      s = $urandom_range(0, STEP_COUNT - 1);
      i = $urandom_range(0, UC_DEPTH - 1);
      add_flip(fill_bank, s, 0, i, $urandom_range(0, UC_STORE_BITS - 1));
      check_bank(fill_bank, $sformatf("single error at step %0d index %0d", s, i), 0, 0, 0);
      flips.delete();

      // Engine 1's copy is never read by the check
      passing_bank(fill_bank);
      void'(pick_valid_word(fill_bank, s, i));
      void'(add_double(fill_bank, s, 1, i));
      check_bank(fill_bank, $sformatf("double error in engine 1 at step %0d index %0d", s, i), 0, 0,
                 0);
      flips.delete();
    end

    // An unreached invalid word fails ECC as well
    plain_bank(1);
    uc_mem[1][7][3] = '0;
    void'(add_double(1, 7, 0, 3));
    check_bank(1, "double error in an unreached invalid word", 8, 7, 3);
    flips.delete();

    // ECC hides the other rules of its word
    plain_bank(0);
    word = nwl_uc_word_t'(uc_mem[0][2][5]);
    word.pipe[0].op[0] = 4'd13;
    uc_mem[0][2][5] = word;
    void'(add_double(0, 2, 0, 5));
    check_bank(0, "double error in a word failing OPCODE", 8, 2, 5);
    flips.delete();

    plain_bank(1);
    word = nwl_uc_word_t'(uc_mem[1][10][12]);
    word.stride = 2'd2;
    word.stride_field = 3'd1;
    uc_mem[1][10][12] = word;
    void'(add_double(1, 10, 0, 12));
    check_bank(1, "double error in a word failing STRIDE", 8, 10, 12);
    flips.delete();

    // ECC instead of REACH at a reached invalid word
    reach_base(1);
    tc_mem[1][0][3] = tc_continue(8'h10, 8'hFE, 4'd5);
    void'(add_double(1, 1, 0, 5));
    check_bank(1, "double error in a reached invalid word", 8, 1, 5);
    flips.delete();

    // A word with an uncorrectable error is not valid for reachability, so
    // no transition entry can match its type
    reach_base(0);
    entry = nwl_tc_entry_t'(tc_continue(8'h11, 8'hFF, 4'd5));
    tc_mem[0][0][3] = entry;
    void'(add_double(0, 0, 0, 2));
    check_bank(0, "double error in the only reaching word", 8, 0, 2);
    flips.delete();

    // Image order decides between ECC and an entry before or after it
    plain_bank(1);
    tc_mem[1][2][4] = TC_ENTRY_BITS'(7);
    void'(add_double(1, 3, 0, 0));
    check_bank(1, "ACTION ahead of a later ECC", 7, 2, 4);
    flips.delete();

    plain_bank(0);
    void'(add_double(0, 1, 0, 15));
    word = nwl_uc_word_t'(uc_mem[0][2][0]);
    word.pipe[1].op[2] = 4'd12;
    uc_mem[0][2][0] = word;
    check_bank(0, "ECC ahead of a later OPCODE", 8, 1, 15);
    flips.delete();

    // A single error beside a double error in another chunk stays in the CRC
    plain_bank(1);
    chunk = add_double(1, 5, 0, 9);
    add_flip(1, 5, 0, 9, ((chunk + 1) % UC_CHUNKS) * CW_BITS + $urandom_range(0, UC_CHUNK_BITS - 1
             ));
    check_bank(1, "double and single errors in one word", 8, 5, 9);
    flips.delete();

    // Single errors in every chunk of one word, data and code bits
    plain_bank(0);
    for (int c = 0; c < UC_CHUNKS; c++) begin
      add_flip(0, 11, 0, 15, c * CW_BITS + ((c % 2 == 0) ? $urandom_range(0, UC_CHUNK_BITS - 1
               ) : $urandom_range(UC_CHUNK_BITS, CW_BITS - 1)));
    end
    check_bank(0, "single errors in six chunks", 0, 0, 0);
    flips.delete();
  endtask

  // Each check starts in the cycle in which the one before reports
  task automatic back_to_back();
    int s;
    int i;
    passing_bank(0);
    passing_bank(1);
    void'(inject(1, 5, s, i));
    for (int n = 0; n < 4; n++) begin
      check_job(n % 2, $sformatf("back-to-back check %0d", n), -1, 0, 0, 0, n != 0);
    end
  endtask

  task automatic reset_mid_check();
    passing_bank(1);
    check_job(1, "reset in mid-check", 0, 0, 0, 301, 0);
    check_job(1, "check after a reset", 0, 0, 0, 0, 0);
    check_job(1, "reset in the last cycle", 0, 0, 0, CHECK_CYCLES - 1, 0);
    check_job(1, "check after a late reset", 0, 0, 0, 0, 0);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    seed = plusarg_seed();
    void'($urandom(seed));

    cycle = 0;
    errors = 0;
    checks_run = 0;
    scenario = "reset";
    start = 1'b0;
    bank = 1'b0;
    bank_in_use = '0;
    load_en = 1'b0;
    load_bank = 1'b0;
    load_index = '0;
    flip_count = 0;
    flip_step = -1;
    done_seen = 1'b0;
    result_seen = '0;
    clear_bank(0);
    clear_bank(1);

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if (done || busy || result != '0) fail("state after reset");
    idle_cycles(10);

    zero_image();
    random_passing();
    each_rule_alone();
    two_failures();
    reachability();
    boundaries();
    stride_rules();
    back_to_back();
    random_mixed();
    stored_errors();
    reset_mid_check();
    idle_cycles(20);

    $display("seed %0d: %0d checks in %0d cycles", seed, checks_run, cycle);
    verdict(errors, "tb_nwl_check");
  end

endmodule
