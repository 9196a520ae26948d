// =============================================================================
// nwl_pkg.sv : Newlyn-PRS shared constants, types and records
// =============================================================================

package nwl_pkg;

  // ===========================================================================
  // Segment bus
  // ===========================================================================
  localparam int SEG_COUNT      = 8;
  localparam int SEG_BYTES      = 32;
  localparam int SEG_BITS       = SEG_BYTES * 8;
  localparam int EMPTY_BITS     = 5;
  localparam int PORT_BITS      = 3;
  localparam int PORT_COUNT     = 8;

  // ===========================================================================
  // Window and packet stamps
  // ===========================================================================
  localparam int WIN_BYTES      = 128;
  localparam int WIN_BITS       = WIN_BYTES * 8;
  localparam int WIN_SEGS       = WIN_BYTES / SEG_BYTES;
  localparam int WIN_LEN_BITS   = 8;
  localparam int SEQ_BITS       = 32;
  localparam int EPOCH_BITS     = 8;
  localparam int GAP_BITS       = 16;
  localparam int BANK_COUNT     = 2;
  localparam int MAX_STARTS     = 4;
  localparam int WAIT_LIMIT     = 4;
  localparam int STAMP_LAG      = 8;

  // ===========================================================================
  // FIFOs
  // ===========================================================================
  localparam int WFIFO_DEPTH    = 32;
  localparam int WFIFO_BANKS    = 4;
  localparam int WFIFO_SLOTS    = 2 * WFIFO_DEPTH;
  localparam int RFIFO_DEPTH    = 64;
  localparam int RFIFO_BANKS    = 2;
  localparam int INFLIGHT_BITS  = 9;

  // ===========================================================================
  // Engines and steps
  // ===========================================================================
  localparam int ENGINE_COUNT   = 2;
  localparam int STEP_COUNT     = 12;
  localparam int STEP_CYCLES    = 8;
  localparam int STEP_BITS      = 4;
  localparam logic [STEP_BITS-1:0] STEP_NONE = 4'hF;

  // ===========================================================================
  // Microcode and transition tables
  // ===========================================================================
  localparam int UC_DEPTH       = 16;
  localparam int UC_INDEX_BITS  = 4;
  localparam int UC_BITS        = 384;
  localparam int TC_ENTRIES     = 32;
  localparam int TC_INDEX_BITS  = 5;
  localparam int TYPE_BITS      = 8;
  localparam int SELECT_BITS    = 32;
  localparam int TC_KEY_BITS    = TYPE_BITS + SELECT_BITS;
  localparam int TBL_DATA_WORDS = 12;
  localparam int TBL_DATA_BITS  = TBL_DATA_WORDS * 32;
  localparam int TBL_RAM_LATENCY = 2;
  localparam int TBL_RD_LATENCY = TBL_RAM_LATENCY + 1;

  // ===========================================================================
  // Stored microcode word, six SECDED chunks
  // ===========================================================================
  localparam int UC_CHUNKS         = 6;
  localparam int UC_CHUNK_BITS     = 64;
  localparam int UC_CODE_BITS      = 8;
  localparam int UC_CW_BITS        = UC_CHUNK_BITS + UC_CODE_BITS;
  localparam int UC_STORE_BITS     = UC_CHUNKS * UC_CW_BITS;
  localparam int UC_CHUNK_IDX_BITS = 3;

  // ===========================================================================
  // SECDED parity matrix
  // ===========================================================================
  localparam int UC_WEIGHT3_COLUMNS = 56;

  // Hsiao (72,64) column of one data bit. Data bits 0 to 55 take the weight-3
  // columns in increasing order, data bits 56 to 63 the first eight weight-5
  // columns.
  function automatic logic [UC_CODE_BITS-1:0] secded_column(input int data_bit);
    logic [UC_CODE_BITS-1:0] column;
    int                      weight;
    int                      rank;
    column = '0;
    weight = (data_bit < UC_WEIGHT3_COLUMNS) ? 3 : 5;
    rank   = (data_bit < UC_WEIGHT3_COLUMNS) ? data_bit : data_bit - UC_WEIGHT3_COLUMNS;
    for (int value = 0; value < (1 << UC_CODE_BITS); value++) begin
      if ($countones(UC_CODE_BITS'(value)) == weight) begin
        if (rank == 0) begin
          column = UC_CODE_BITS'(value);
        end
        rank--;
      end
    end
    return column;
  endfunction

  function automatic logic [UC_CHUNK_BITS-1:0][UC_CODE_BITS-1:0] secded_columns();
    logic [UC_CHUNK_BITS-1:0][UC_CODE_BITS-1:0] columns;
    for (int data_bit = 0; data_bit < UC_CHUNK_BITS; data_bit++) begin
      columns[data_bit] = secded_column(data_bit);
    end
    return columns;
  endfunction

  // ===========================================================================
  // Step datapath
  // ===========================================================================
  localparam int REGION_BYTES   = 64;
  localparam int REGION_BITS    = REGION_BYTES * 8;
  localparam int REGION_OFF_BITS = 6;
  localparam int FIELD_COUNT    = 8;
  localparam int FIELD_BITS     = 32;
  localparam int BIT_OFF_BITS   = 9;
  localparam int WIDTH_BITS     = 5;
  localparam int PIPE_COUNT     = 3;
  localparam int OP_COUNT       = 4;
  localparam int OPND_COUNT     = OP_COUNT + 1;
  localparam int VALUE_BITS     = 32;
  localparam int CONST_COUNT    = 3;
  localparam int CONST_BITS     = 16;
  localparam int OFFSET_BITS    = 16;
  localparam int REACH_BITS     = 8;
  localparam int STRIDE_BITS    = 2;
  localparam int FIELD_SEL_BITS = $clog2(FIELD_COUNT);

  // ===========================================================================
  // Key and header map
  // ===========================================================================
  localparam int KW_COUNT       = 4;
  localparam int KEY_BYTES      = 64;
  localparam int KEY_BITS       = KEY_BYTES * 8;
  localparam int KEY_OFF_BITS   = 6;
  localparam int KW_SRC_BITS    = 6;
  localparam int KW_COUNT_BITS  = 4;
  localparam int COPY_MAX       = 16;
  localparam int MAP_COUNT      = 12;
  localparam int MAP_OFF_BITS   = 8;
  localparam int MAP_CNT_BITS   = 4;

  // ===========================================================================
  // Enumerations
  // ===========================================================================
  typedef enum logic [3:0] {
    EXC_NONE        = 4'd0,
    EXC_RX_ERROR    = 4'd1,
    EXC_NO_PROGRAM  = 4'd2,
    EXC_ECC         = 4'd3,
    EXC_UNKNOWN     = 4'd4,
    EXC_TRUNCATED   = 4'd5,
    EXC_WINDOW      = 4'd6,
    EXC_MALFORMED   = 4'd7,
    EXC_NO_PROGRESS = 4'd8,
    EXC_CHECKSUM    = 4'd9,
    EXC_DEPTH       = 4'd10
  } nwl_exc_kind_e;

  typedef enum logic [1:0] {
    ST_ACTIVE = 2'd0,
    ST_DONE   = 2'd1,
    ST_EXCEPT = 2'd2
  } nwl_state_e;

  typedef enum logic [3:0] {
    OP_PASS = 4'd0,
    OP_ADD  = 4'd1,
    OP_SUB  = 4'd2,
    OP_AND  = 4'd3,
    OP_OR   = 4'd4,
    OP_XOR  = 4'd5,
    OP_SHL  = 4'd6,
    OP_SHR  = 4'd7,
    OP_EQ   = 4'd8,
    OP_NE   = 4'd9,
    OP_LT   = 4'd10,
    OP_GE   = 4'd11,
    OP_CTZ  = 4'd12
  } nwl_opcode_e;

  typedef enum logic [3:0] {
    OPND_F0     = 4'd0,
    OPND_F1     = 4'd1,
    OPND_F2     = 4'd2,
    OPND_F3     = 4'd3,
    OPND_F4     = 4'd4,
    OPND_F5     = 4'd5,
    OPND_F6     = 4'd6,
    OPND_F7     = 4'd7,
    OPND_C0     = 4'd8,
    OPND_C1     = 4'd9,
    OPND_C2     = 4'd10,
    OPND_C01    = 4'd11,
    OPND_ZERO   = 4'd12,
    OPND_OFFSET = 4'd13,
    OPND_WINLEN = 4'd14,
    OPND_PORT   = 4'd15
  } nwl_opnd_e;

  typedef enum logic [2:0] {
    RES_P0    = 3'd0,
    RES_P1    = 3'd1,
    RES_P2    = 3'd2,
    RES_CONST = 3'd3,
    RES_ITE   = 3'd4
  } nwl_res_src_e;

  typedef enum logic [3:0] {
    KV_F0  = 4'd0,
    KV_F1  = 4'd1,
    KV_F2  = 4'd2,
    KV_F3  = 4'd3,
    KV_F4  = 4'd4,
    KV_F5  = 4'd5,
    KV_F6  = 4'd6,
    KV_F7  = 4'd7,
    KV_P0  = 4'd8,
    KV_P1  = 4'd9,
    KV_P2  = 4'd10,
    KV_C0  = 4'd11,
    KV_C1  = 4'd12,
    KV_C2  = 4'd13,
    KV_C01 = 4'd14
  } nwl_kv_src_e;

  typedef enum logic [STRIDE_BITS-1:0] {
    STRIDE_NONE  = 2'd0,
    STRIDE_TWO   = 2'd1,
    STRIDE_FOUR  = 2'd2,
    STRIDE_EIGHT = 2'd3
  } nwl_stride_e;

  typedef enum logic [1:0] {
    ACT_CONTINUE = 2'd0,
    ACT_DONE     = 2'd1,
    ACT_REJECT   = 2'd2
  } nwl_action_e;

  typedef enum logic [1:0] {
    TBL_UCODE = 2'd0,
    TBL_TCAM  = 2'd1,
    TBL_PORT  = 2'd2
  } nwl_table_e;

  // ===========================================================================
  // Microcode word, least significant section last
  // ===========================================================================
  typedef struct packed {
    logic [2:0]                 size_src;
    logic [2:0]                 sel_src;
    logic                       csum_en;
    logic                       map_en;
    logic [REGION_OFF_BITS-1:0] region_off;
    logic [TYPE_BITS-1:0]       hdr_type;
    logic                       valid;
  } nwl_uc_ctrl_t;

  typedef struct packed {
    logic [WIDTH_BITS-1:0]   width_m1;
    logic [BIT_OFF_BITS-1:0] bit_off;
    logic                    look;
    logic                    en;
  } nwl_uc_ext_t;

  typedef struct packed {
    logic [OP_COUNT-1:0][3:0]   op;
    logic [OPND_COUNT-1:0][3:0] opnd;
  } nwl_uc_pipe_t;

  typedef struct packed {
    logic [KW_COUNT_BITS-1:0] count_m1;
    logic [KEY_OFF_BITS-1:0]  key_off;
    logic [KW_SRC_BITS-1:0]   src;
    logic                     copy;
    logic                     en;
  } nwl_uc_kw_t;

  typedef struct packed {
    logic [STRIDE_BITS-1:0]                 stride;
    logic [FIELD_SEL_BITS-1:0]              stride_field;
    logic [CONST_COUNT-1:0][CONST_BITS-1:0] consts;
    nwl_uc_kw_t [KW_COUNT-1:0]              kw;
    nwl_uc_pipe_t [PIPE_COUNT-1:0]          pipe;
    nwl_uc_ext_t [FIELD_COUNT-1:0]          ext;
    nwl_uc_ctrl_t                           ctrl;
  } nwl_uc_word_t;

  // ===========================================================================
  // Transition and port start entries
  // ===========================================================================
  typedef struct packed {
    logic [TC_KEY_BITS-1:0]   mask;
    logic [TC_KEY_BITS-1:0]   value;
    logic [UC_INDEX_BITS-1:0] next_index;
    logic [1:0]               action;
    logic                     valid;
  } nwl_tc_entry_t;

  typedef struct packed {
    logic [7:0]               start_offset;
    logic [UC_INDEX_BITS-1:0] start_index;
    logic                     valid;
  } nwl_port_entry_t;

  // ===========================================================================
  // Window FIFO entry
  // ===========================================================================
  typedef struct packed {
    logic [WIN_BITS-1:0]     data;
    logic [WIN_LEN_BITS-1:0] len;
    logic                    long_pkt;
    logic                    rx_error;
    logic                    prog_ok;
    logic [PORT_BITS-1:0]    port;
    logic [SEQ_BITS-1:0]     seq;
    logic [EPOCH_BITS-1:0]   epoch;
    logic [GAP_BITS-1:0]     gap;
  } nwl_win_t;

  // ===========================================================================
  // Packet context and result
  // ===========================================================================
  typedef struct packed {
    logic [TYPE_BITS-1:0]    hdr_type;
    logic [MAP_OFF_BITS-1:0] offset;
  } nwl_map_entry_t;

  typedef struct packed {
    logic [3:0]              kind;
    logic [STEP_BITS-1:0]    step;
    logic [TYPE_BITS-1:0]    hdr_type;
    logic [MAP_OFF_BITS-1:0] offset;
  } nwl_exc_t;

  typedef struct packed {
    logic [WIN_BITS-1:0]            window;
    logic [WIN_LEN_BITS-1:0]        win_len;
    logic                           long_pkt;
    logic [SEQ_BITS-1:0]            seq;
    logic [PORT_BITS-1:0]           port;
    logic [EPOCH_BITS-1:0]          epoch;
    logic [GAP_BITS-1:0]            gap;
    logic [1:0]                     state;
    logic [UC_INDEX_BITS-1:0]       index;
    logic [OFFSET_BITS-1:0]         offset;
    logic [KEY_BITS-1:0]            key;
    nwl_map_entry_t [MAP_COUNT-1:0] map;
    logic [MAP_CNT_BITS-1:0]        map_count;
    nwl_exc_t                       exc;
  } nwl_ctx_t;

  typedef struct packed {
    logic [SEQ_BITS-1:0]            seq;
    logic [PORT_BITS-1:0]           port;
    logic [EPOCH_BITS-1:0]          epoch;
    logic [KEY_BITS-1:0]            key;
    nwl_map_entry_t [MAP_COUNT-1:0] map;
    logic [MAP_CNT_BITS-1:0]        map_count;
    logic [OFFSET_BITS-1:0]         end_offset;
    nwl_exc_t                       exc;
    logic [GAP_BITS-1:0]            gap;
  } nwl_result_t;

  // ===========================================================================
  // Table access from nwl_cfg to the stages
  // ===========================================================================
  typedef struct packed {
    logic                     valid;
    logic                     write;
    logic [1:0]               table_id;
    logic                     bank;
    logic [STEP_BITS-1:0]     step;
    logic [TC_INDEX_BITS-1:0] index;
    logic [TBL_DATA_BITS-1:0] wdata;
  } nwl_tbl_req_t;

  // ===========================================================================
  // Table replacement: check, commit and revert
  // ===========================================================================
  localparam int CRC_BITS       = 32;
  localparam int CHECK_ENTRIES  = PORT_COUNT + STEP_COUNT * (UC_DEPTH + TC_ENTRIES);
  localparam int CHECK_CYCLES   = 600;
  localparam int RULE_BITS      = 4;
  localparam int REASON_BITS    = 4;

  typedef enum logic [RULE_BITS-1:0] {
    RULE_NONE    = 4'd0,
    RULE_REACH   = 4'd1,
    RULE_EXTRACT = 4'd2,
    RULE_COPY    = 4'd3,
    RULE_KEY     = 4'd4,
    RULE_OPCODE  = 4'd5,
    RULE_SOURCE  = 4'd6,
    RULE_ACTION  = 4'd7,
    RULE_ECC     = 4'd8,
    RULE_STRIDE  = 4'd9
  } nwl_rule_e;

  typedef enum logic [1:0] {
    CACT_NONE   = 2'd0,
    CACT_COMMIT = 2'd1,
    CACT_REVERT = 2'd2
  } nwl_commit_act_e;

  typedef enum logic [REASON_BITS-1:0] {
    REASON_NONE         = 4'd0,
    REASON_NOT_ARMED    = 4'd1,
    REASON_NOT_CHECKED  = 4'd2,
    REASON_CHECK_FAILED = 4'd3,
    REASON_CRC_MISMATCH = 4'd4,
    REASON_BANK_IN_USE  = 4'd5,
    REASON_ACCESS_BUSY  = 4'd6,
    REASON_NO_REVERT    = 4'd7
  } nwl_reason_e;

  // Result of the last completed check
  typedef struct packed {
    logic [CRC_BITS-1:0]      crc;
    logic [TC_INDEX_BITS-1:0] index;
    logic [STEP_BITS-1:0]     step;
    logic [RULE_BITS-1:0]     rule;
    logic                     pass;
    logic                     bank;
  } nwl_check_res_t;

  // Last strobe, COMMIT_STATUS bits 7:0
  typedef struct packed {
    logic [REASON_BITS-1:0] reason;
    logic [1:0]             action;
    logic                   accepted;
    logic                   seen;
  } nwl_commit_status_t;

  // Bank state, BANK_STATUS bits 6:0
  typedef struct packed {
    logic [BANK_COUNT-1:0] checked;
    logic [BANK_COUNT-1:0] committed;
    logic [BANK_COUNT-1:0] in_use;
    logic                  active;
  } nwl_bank_status_t;

  // ===========================================================================
  // Microcode read errors
  // ===========================================================================
  // One read of one word. The chunk is the lowest chunk with an
  // uncorrectable error, else the lowest corrected chunk.
  typedef struct packed {
    logic                         corrected;
    logic                         uncorrectable;
    logic [UC_CHUNK_IDX_BITS-1:0] chunk;
    logic                         bank;
    logic [UC_INDEX_BITS-1:0]     index;
  } nwl_ecc_evt_t;

  // ECC_LOG register bits 18:0
  typedef struct packed {
    logic [UC_CHUNK_IDX_BITS-1:0] chunk;
    logic [UC_INDEX_BITS-1:0]     index;
    logic [STEP_BITS-1:0]         step;
    logic [2:0]                   zero;
    logic                         bank;
    logic                         engine;
    logic                         table_read;
    logic                         uncorrectable;
    logic                         valid;
  } nwl_ecc_log_t;

  // ===========================================================================
  // Receive events, counts per cycle
  // ===========================================================================
  typedef struct packed {
    logic [3:0] starts;
    logic [2:0] fifo_drop;
    logic [2:0] start_drop;
    logic [3:0] open_start;
    logic       wait_timeout;
    logic [3:0] orphan;
  } nwl_rx_evt_t;

  // ===========================================================================
  // RAM wrappers
  // ===========================================================================
  localparam int RAM_FLOP_MAX_BITS = 4096;

  // Arrays above RAM_FLOP_MAX_BITS are tiled from macros. Proofs keep the flop
  // array, because the formal harnesses read its words and no macro model is
  // loaded there.
  function automatic bit ram_use_macro(input int depth, input int width);
    bit use_macro;
    use_macro = (depth * width) > RAM_FLOP_MAX_BITS;
`ifdef FORMAL
    use_macro = 1'b0;
`endif
    return use_macro;
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [GAP_BITS-1:0] gap_add(input logic [GAP_BITS-1:0] gap_a,
                                                  input logic [GAP_BITS-1:0] gap_b);
    logic [GAP_BITS:0] sum;
    sum = {1'b0, gap_a} + {1'b0, gap_b};
    return sum[GAP_BITS] ? {GAP_BITS{1'b1}} : sum[GAP_BITS-1:0];
  endfunction

  // The window, state and index of the context are not part of a result
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic nwl_result_t ctx_to_result(input nwl_ctx_t ctx);
    nwl_result_t res;
    res.seq        = ctx.seq;
    res.port       = ctx.port;
    res.epoch      = ctx.epoch;
    res.key        = ctx.key;
    res.map        = ctx.map;
    res.map_count  = ctx.map_count;
    res.end_offset = ctx.offset;
    res.exc        = ctx.exc;
    res.gap        = ctx.gap;
    return res;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
