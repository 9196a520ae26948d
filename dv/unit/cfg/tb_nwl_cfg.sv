// =============================================================================
// tb_nwl_cfg.sv : Unit testbench for the configuration block
// =============================================================================

module tb_nwl_cfg;
  import nwl_pkg::*;
  import nwl_tb_unit_pkg::*;
  import nwl_tb_regs_pkg::*;

  // ===========================================================================
  // Register fields
  // ===========================================================================
  localparam int DATA_WORDS = 12;

  // Counters in the order of the register map, CNT_KIND0 to 10 last
  localparam int CNT_STARTS = 0;
  localparam int CNT_WIN_DROP = 1;
  localparam int CNT_START_DROP = 2;
  localparam int CNT_RES_DROP = 3;
  localparam int CNT_RX_BREAK = 4;
  localparam int CNT_ORPHAN = 5;
  localparam int CNT_RESULTS = 6;
  localparam int CNT_ECC_CORR = 7;
  localparam int CNT_ECC_UNCORR = 8;
  localparam int CNT_COMMIT = 9;
  localparam int CNT_REVERT = 10;
  localparam int CNT_REFUSED = 11;
  localparam int CNT_KIND0 = 12;
  localparam int COUNT_LAG = 4;

  localparam int IRQ_TBL_ERR = 0;
  localparam int IRQ_ADDR_ERR = 1;
  localparam int IRQ_WIN_DROP = 2;
  localparam int IRQ_RES_DROP = 3;
  localparam int IRQ_RX_BREAK = 4;
  localparam int IRQ_ORPHAN = 5;
  localparam int IRQ_COMMIT_REFUSED = 6;
  localparam int IRQ_DRAIN_DONE = 7;
  localparam int IRQ_CHECK_DONE = 8;
  localparam int IRQ_ECC_CORR = 9;
  localparam int IRQ_ECC_UNCORR = 10;
  localparam int IRQ_BITS = 11;
  localparam bit [31:0] IRQ_ALL = 32'h7FF;


  // COMMIT_CTRL actions and strobe refusal reasons
  localparam int ACT_NONE = 0;
  localparam int ACT_COMMIT = 1;
  localparam int ACT_REVERT = 2;
  localparam int R_NONE = 0;
  localparam int R_NOT_ARMED = 1;
  localparam int R_NOT_CHECKED = 2;
  localparam int R_CHECK_FAILED = 3;
  localparam int R_CRC_MISMATCH = 4;
  localparam int R_BANK_IN_USE = 5;
  localparam int R_ACCESS_BUSY = 6;
  localparam int R_NO_REVERT = 7;
  localparam bit [31:0] STROBE = 32'h100;

  // Table geometry and entry sizes
  localparam int T_UCODE = 0;
  localparam int T_TCAM = 1;
  localparam int T_PORT = 2;
  localparam int STEPS = 12;
  localparam int UCODE_WORDS = 16;
  localparam int TCAM_ENTRIES = 32;
  localparam int PORTS = 8;
  localparam int UCODE_BITS = 384;
  localparam int TCAM_BITS = 87;
  localparam int PORT_ENTRY = 13;
  localparam int IMAGE_READS = STEPS * (UCODE_WORDS + TCAM_ENTRIES);
  localparam int CHECK_TIME = 600;
  localparam int LAG = 8;
  localparam bit [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;

  localparam int MAX_WAIT = 4;
  localparam int ACCESS_LIMIT = 20;
  localparam int MAX_LIFETIME = 150;
  localparam int ERROR_PRINTS = 30;

  // CMD verdicts
  localparam int CMD_ACCEPT = 0;
  localparam int CMD_ACTIVE = 1;
  localparam int CMD_IN_USE = 2;
  localparam int CMD_ILLEGAL = 3;
  localparam int CMD_IN_RESET = 4;
  localparam int CMD_CHECKING = 5;
  localparam int CMD_VERDICTS = 6;

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  bit [63:0] rng_state;

  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // Initial content of a stage RAM entry never written by the test
  function automatic bit [UCODE_BITS-1:0] seed_entry(int key);
    bit [63:0] state;
    bit [UCODE_BITS-1:0] entry;
    state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(key) * 64'hBF58_476D_1CE4_E5B9);
    for (int word = 0; word < UCODE_BITS / 32; word++) begin
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      entry[word*32+:32] = state[31:0];
    end
    return entry;
  endfunction

  function automatic int table_key(int table_id, int bank, int step, int index);
    return ((table_id * 2 + bank) * 16 + step) * 32 + index;
  endfunction

  // Fake stage tables, shared by the model and the stage answer
  bit [UCODE_BITS-1:0] stage_ucode[int];
  bit [ TCAM_BITS-1:0] stage_tcam [int];

  function automatic bit [UCODE_BITS-1:0] stage_entry(int table_id, int entry_key);
    if (table_id == T_UCODE) begin
      return stage_ucode.exists(entry_key) ? stage_ucode[entry_key] : seed_entry(entry_key);
    end
    return stage_tcam.exists(
        entry_key
    ) ? UCODE_BITS'(stage_tcam[entry_key]) : UCODE_BITS'(seed_entry(
        entry_key
    ) & {TCAM_BITS{1'b1}});
  endfunction

  // CRC-32 of IEEE 802.3, reflected, entry bits in the order 0, 1, 2
  function automatic bit [31:0] crc_entry(bit [31:0] crc, bit [UCODE_BITS-1:0] bits, int width);
    for (int index = 0; index < DATA_WORDS * 32; index++) begin
      bit data_bit = (index < width) ? bits[index] : 1'b0;
      if (crc[0] ^ data_bit) crc = (crc >> 1) ^ CRC_POLY_REFLECTED;
      else crc = crc >> 1;
    end
    return crc;
  endfunction

  // Expected result of a check, written by the test for each image it builds
  typedef struct {
    bit known;
    int rule;
    int step;
    int index;
  } verdict_t;

  // ===========================================================================
  // Reference register model
  // ===========================================================================
  class cfg_model;
    bit                        parse_en;
    bit       [  IRQ_BITS-1:0] irq_status;
    bit       [  IRQ_BITS-1:0] irq_enable;
    bit       [          12:0] cmd;
    bit       [          31:0] data          [   DATA_WORDS];
    bit       [          31:0] counter       [COUNTER_COUNT];
    bit       [          31:0] counter_hist  [COUNTER_COUNT] [$];
    bit       [          18:0] ecc_log;
    bit                        log_clear;
    int                        inflight      [            2];
    bit       [UCODE_BITS-1:0] ucode[int];
    bit       [ TCAM_BITS-1:0] tcam[int];
    bit       [PORT_ENTRY-1:0] port[int];

    // Epoch, banks and strobe
    int                        now;
    bit                        fresh;
    bit       [           7:0] epoch;
    int                        last_active   [            2];
    bit                        committed     [            2];
    bit                        checked       [            2];
    bit                        passed        [            2];
    bit       [          31:0] bank_crc      [            2];
    bit       [           1:0] action;
    bit       [          31:0] commit_crc;
    bit       [           7:0] commit_status;
    bit       [          31:0] commit_seq;
    int                        seq_due;
    bit                        drain;
    bit                        cmd_pending;

    // Check
    int                        check_start;
    int                        check_bank;
    bit                        check_done;
    bit       [          31:0] check_status;
    bit       [          31:0] check_crc;
    bit       [          31:0] next_crc;
    verdict_t                  next_verdict;
    verdict_t                  image_verdict [            2];

    function new();
      reset();
    endfunction

    // Tables keep their contents
    function void reset();
      parse_en   = 1'b0;
      irq_status = '0;
      irq_enable = '0;
      cmd        = '0;
      foreach (data[word]) data[word] = '0;
      foreach (counter[index]) begin
        counter[index] = '0;
        counter_hist[index].delete();
        repeat (COUNT_LAG) counter_hist[index].push_back('0);
      end
      ecc_log       = '0;
      log_clear     = 1'b0;
      inflight[0]   = 0;
      inflight[1]   = 0;
      fresh         = 1'b1;
      epoch         = '0;
      last_active   = '{-1000, -1000};
      committed     = '{0, 0};
      checked       = '{0, 0};
      passed        = '{0, 0};
      bank_crc      = '{0, 0};
      action        = '0;
      commit_crc    = '0;
      commit_status = '0;
      commit_seq    = '0;
      seq_due       = -1;
      drain         = 1'b0;
      cmd_pending   = 1'b0;
      check_start   = -10000;
      check_bank    = 0;
      check_done    = 1'b0;
      check_status  = '0;
      check_crc     = '0;
    endfunction

    function int active();
      return int'(epoch[0]);
    endfunction

    function int shadow();
      return 1 - int'(epoch[0]);
    endfunction

    // Active, counted in flight, or active within the last STAMP_LAG cycles
    function bit in_use(int bank, int cycle);
      return active() == bank || inflight[bank] != 0 || (cycle - last_active[bank] <= LAG);
    endfunction

    function bit commit_done();
      return !fresh && !in_use(shadow(), now);
    endfunction

    // The check runs from its first access cycle for CHECK_CYCLES cycles,
    // and CHECK_STATUS.BUSY shows from the cycle after the first
    function bit check_running(int cycle);
      return cycle >= check_start && cycle < check_start + CHECK_TIME;
    endfunction

    function bit check_busy(int cycle);
      return cycle > check_start && cycle < check_start + CHECK_TIME;
    endfunction

    function bit access_busy();
      return cmd_pending || check_running(now);
    endfunction

    static function bit [31:0] merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] strb);
      bit [31:0] result;
      for (int lane = 0; lane < 4; lane++) begin
        result[lane*8+:8] = strb[lane] ? wdata[lane*8+:8] : old[lane*8+:8];
      end
      return result;
    endfunction

    static function bit is_data(bit [11:0] addr);
      return addr[11:2] >= REG_DATA0[11:2] && addr[11:2] < REG_DATA0[11:2] + DATA_WORDS;
    endfunction

    // Counter index of an address, -1 for other addresses
    static function int counter_index(bit [11:0] addr);
      if (addr[11:2] >= REG_CNT_STARTS[11:2] && addr[11:2] < REG_CNT_STARTS[11:2] + LOW_COUNTERS)
        return int'(addr[11:2] - REG_CNT_STARTS[11:2]);
      if (addr[11:2] >= REG_CNT_KIND0[11:2] && addr[11:2] < REG_CNT_KIND0[11:2] + KIND_COUNT)
        return CNT_KIND0 + int'(addr[11:2] - REG_CNT_KIND0[11:2]);
      return -1;
    endfunction

    static function bit is_counter(bit [11:0] addr);
      return counter_index(addr) >= 0;
    endfunction

    // Values a counter read set up now may return: the count of events up to
    // one to COUNT_LAG cycles back
    function bit counter_ok(int index, bit [31:0] value);
      for (int age = 0; age < COUNT_LAG; age++) begin
        if (counter_hist[index][age] == value) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Called once per cycle before the events of the cycle are added
    function void age_counters();
      foreach (counter[index]) begin
        counter_hist[index].push_front(counter[index]);
        counter_hist[index].pop_back();
      end
    endfunction

    static function bit mapped(bit [11:0] addr);
      bit [11:0] word;
      word = {addr[11:2], 2'b00};
      if (is_data(addr) || is_counter(addr)) return 1'b1;
      case (word)
        REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_EPOCH,
        REG_INFLIGHT, REG_COMMIT_STATUS, REG_COMMIT_SEQ, REG_BANK_STATUS, REG_COMMIT_CRC,
        REG_COMMIT_CTRL, REG_CHECK_CTRL, REG_CHECK_STATUS, REG_CHECK_CRC, REG_CMD, REG_ECC_LOG:
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    function bit [31:0] bank_status();
      bit [31:0] value = '0;
      value[0] = epoch[0];
      for (int bank = 0; bank < 2; bank++) begin
        value[1+bank] = in_use(bank, now);
        value[3+bank] = committed[bank];
        value[5+bank] = checked[bank] && passed[bank];
      end
      return value;
    endfunction

    function bit [31:0] read(bit [11:0] addr);
      bit [11:0] word;
      word = {addr[11:2], 2'b00};
      if (!mapped(addr)) return '0;
      if (is_data(addr)) return data[addr[11:2]-REG_DATA0[11:2]];
      if (is_counter(addr)) return counter[counter_index(addr)];
      case (word)
        REG_ID: return ID_VALUE;
        REG_VERSION: return VERSION_VALUE;
        REG_CTRL: return {31'd0, parse_en};
        // BUSY never reads as set, since APB is held during a table access
        REG_STATUS: return {28'd0, check_busy(now), 1'b0, commit_done(), parse_en};
        REG_IRQ_STATUS: return 32'(irq_status);
        REG_IRQ_ENABLE: return 32'(irq_enable);
        REG_EPOCH: return {23'd0, epoch[0], epoch};
        REG_INFLIGHT: return {7'd0, 9'(inflight[1]), 7'd0, 9'(inflight[0])};
        REG_COMMIT_STATUS: return 32'(commit_status);
        REG_COMMIT_SEQ: return commit_seq;
        REG_BANK_STATUS: return bank_status();
        REG_COMMIT_CRC: return commit_crc;
        REG_COMMIT_CTRL: return 32'(action);
        REG_CHECK_STATUS: return check_status | 32'(check_busy(now)) | (check_done ? 32'h2 : 32'h0);
        REG_CHECK_CRC: return check_crc;
        REG_CMD: return 32'(cmd);
        REG_ECC_LOG: return 32'(ecc_log);
        default: return '0;
      endcase
    endfunction

    // Register write other than CMD and CHECK_CTRL, returns the IRQ_STATUS
    // clear mask. Runs after the strobe of the same cycle.
    function bit [IRQ_BITS-1:0] write(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
      bit [11:0] word;
      bit [31:0] merged;
      word = {addr[11:2], 2'b00};
      if (is_data(addr)) begin
        data[addr[11:2]-REG_DATA0[11:2]] = merge(data[addr[11:2]-REG_DATA0[11:2]], wdata, strb);
        return '0;
      end
      case (word)
        REG_CTRL: begin
          merged   = merge({31'd0, parse_en}, wdata, strb);
          parse_en = merged[0];
        end
        REG_IRQ_ENABLE: begin
          merged     = merge(32'(irq_enable), wdata, strb);
          irq_enable = merged[IRQ_BITS-1:0];
        end
        REG_IRQ_STATUS: begin
          merged = merge(32'h0, wdata, strb);
          return merged[IRQ_BITS-1:0];
        end
        REG_COMMIT_CRC: commit_crc = merge(commit_crc, wdata, strb);
        REG_ECC_LOG: begin
          merged    = merge(32'h0, wdata, strb);
          log_clear = merged[0];
        end
        REG_COMMIT_CTRL: begin
          if (!(strb[1] && wdata[8]) && strb[0]) action = wdata[1:0];
        end
        default: ;
      endcase
      return '0;
    endfunction

    // Strobe verdict in the order of the reason table
    function int strobe_reason();
      bit [31:0] crc;
      int bank = shadow();
      if (action != 2'(ACT_COMMIT) && action != 2'(ACT_REVERT)) return R_NOT_ARMED;
      if (access_busy()) return R_ACCESS_BUSY;
      if (action == 2'(ACT_COMMIT)) begin
        if (in_use(bank, now)) return R_BANK_IN_USE;
        if (!checked[bank]) return R_NOT_CHECKED;
        if (!passed[bank]) return R_CHECK_FAILED;
        if (bank_crc[bank] != commit_crc) return R_CRC_MISMATCH;
        return R_NONE;
      end
      if (!committed[bank]) return R_NO_REVERT;
      return R_NONE;
    endfunction

    // Returns the reason, applies the outcome
    function int strobe();
      int reason = strobe_reason();
      int armed = (action == 2'(ACT_COMMIT) || action == 2'(ACT_REVERT)) ? int'(action) : 0;
      commit_status = {4'(reason), 2'(armed), reason == R_NONE, 1'b1};
      if (reason == R_NONE) begin
        if (action == 2'(ACT_COMMIT)) committed[shadow()] = 1'b1;
        epoch   = epoch + 8'd1;
        drain   = 1'b1;
        seq_due = now + 2;
      end
      action = '0;
      return reason;
    endfunction

    function bit [12:0] cmd_merge(bit [31:0] wdata, bit [3:0] strb);
      bit [31:0] merged;
      merged = merge(32'(cmd), wdata, strb);
      return merged[12:0];
    endfunction

    static function bit cmd_legal(bit [12:0] value);
      int table_id = int'(value[1:0]);
      int step = int'(value[7:4]);
      int index = int'(value[12:8]);
      case (table_id)
        T_UCODE: return step < STEPS && index < UCODE_WORDS;
        T_TCAM:  return step < STEPS && index < TCAM_ENTRIES;
        T_PORT:  return index < PORTS;
        default: return 1'b0;
      endcase
    endfunction

    // On the state after a strobe of the same cycle
    function int cmd_check(bit [12:0] value);
      int bank = int'(value[2]);
      if (bank == active()) return CMD_ACTIVE;
      if (in_use(bank, now)) return CMD_IN_USE;
      if (check_busy(now)) return CMD_CHECKING;
      if (!cmd_legal(value)) return CMD_ILLEGAL;
      return CMD_ACCEPT;
    endfunction

    function bit check_allowed();
      return !in_use(shadow(), now) && !check_busy(now);
    endfunction

    function bit [DATA_WORDS*32-1:0] data_bits();
      bit [DATA_WORDS*32-1:0] bits;
      foreach (data[word]) bits[word*32+:32] = data[word];
      return bits;
    endfunction

    // Completion of an accepted command
    function void execute(bit [12:0] value);
      int                     table_id = int'(value[1:0]);
      int                     bank = int'(value[2]);
      bit                     is_write = value[3];
      int                     step = int'(value[7:4]);
      int                     index = int'(value[12:8]);
      int                     entry_key;
      bit [DATA_WORDS*32-1:0] bits;
      cmd       = value;
      bits      = data_bits();
      entry_key = table_key(table_id, bank, table_id == T_PORT ? 0 : step, index);
      if (is_write) begin
        case (table_id)
          T_UCODE: ucode[entry_key] = bits[UCODE_BITS-1:0];
          T_TCAM:  tcam[entry_key] = bits[TCAM_BITS-1:0];
          default: port[entry_key] = bits[PORT_ENTRY-1:0];
        endcase
      end else begin
        case (table_id)
          T_UCODE: begin
            bits = stage_entry(T_UCODE, entry_key);
            foreach (data[word]) data[word] = bits[word*32+:32];
          end
          T_TCAM: begin
            bits = stage_entry(T_TCAM, entry_key);
            for (int word = 0; word < 3; word++) data[word] = bits[word*32+:32];
          end
          default: begin
            data[0] = 32'(port[entry_key]);
          end
        endcase
      end
    endfunction

    // CRC of a bank image in the order port, then per step words and entries
    function bit [31:0] image_crc(int bank, output bit complete);
      bit [31:0] crc = 32'hFFFF_FFFF;
      complete = 1'b1;
      for (int index = 0; index < PORTS; index++) begin
        int entry_key = table_key(T_PORT, bank, 0, index);
        if (!port.exists(entry_key)) complete = 1'b0;
        crc =
            crc_entry(crc, UCODE_BITS'(port.exists(entry_key) ? port[entry_key] : '0), PORT_ENTRY);
      end
      for (int step = 0; step < STEPS; step++) begin
        for (int index = 0; index < UCODE_WORDS; index++) begin
          crc = crc_entry(crc, stage_entry(T_UCODE, table_key(T_UCODE, bank, step, index)),
                          UCODE_BITS);
        end
        for (int index = 0; index < TCAM_ENTRIES; index++) begin
          crc =
              crc_entry(crc, stage_entry(T_TCAM, table_key(T_TCAM, bank, step, index)), TCAM_BITS);
        end
      end
      return ~crc;
    endfunction
  endclass

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                                  clk;
  logic                                                  rst_n;
  logic                                                  psel;
  logic                                                  penable;
  logic                                                  pwrite;
  logic            [             11:0]                   paddr;
  logic            [             31:0]                   pwdata;
  logic            [              3:0]                   pstrb;
  logic            [              2:0]                   pprot;
  logic                                                  pready;
  logic            [             31:0]                   prdata;
  logic                                                  pslverr;
  logic                                                  irq;
  logic                                                  commit;
  logic                                                  commit_done;
  logic            [   EPOCH_BITS-1:0]                   epoch;
  logic                                                  prog_ok;
  nwl_port_entry_t [   BANK_COUNT-1:0][  PORT_COUNT-1:0] port_table;
  nwl_tbl_req_t                                          tbl_req;
  logic            [TBL_DATA_BITS-1:0]                   tbl_rdata;
  logic            [   BANK_COUNT-1:0][             2:0] inflight_inc;
  logic            [   BANK_COUNT-1:0][             2:0] inflight_dec;
  logic            [ ENGINE_COUNT-1:0]                   exit_valid;
  logic            [ ENGINE_COUNT-1:0]                   exit_bank;
  nwl_rx_evt_t                                           rx_evt;
  logic            [              1:0]                   res_drop;
  logic            [     SEQ_BITS-1:0]                   next_seq;
  logic            [              1:0]                   res_valid;
  logic                                                  res_ready;
  logic            [              1:0][             3:0] res_kind;
  nwl_ecc_evt_t    [   STEP_COUNT-1:0][ENGINE_COUNT-1:0] ecc_evt;
  nwl_ecc_evt_t                                          tbl_ecc;

  nwl_cfg u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_pready      (pready),
      .o_prdata      (prdata),
      .o_pslverr     (pslverr),
      .o_irq         (irq),
      .i_commit      (commit),
      .o_commit_done (commit_done),
      .o_epoch       (epoch),
      .o_prog_ok     (prog_ok),
      .o_port_table  (port_table),
      .o_tbl_req     (tbl_req),
      .i_tbl_rdata   (tbl_rdata),
      .i_inflight_inc(inflight_inc),
      .i_inflight_dec(inflight_dec),
      .i_exit_valid  (exit_valid),
      .i_exit_bank   (exit_bank),
      .i_rx_evt      (rx_evt),
      .i_res_drop    (res_drop),
      .i_next_seq    (next_seq),
      .i_res_valid   (res_valid),
      .i_res_ready   (res_ready),
      .i_res_kind    (res_kind),
      .i_ecc_evt     (ecc_evt),
      .i_tbl_ecc     (tbl_ecc)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Testbench state
  // ===========================================================================
  typedef struct {
    nwl_rx_evt_t                                     rx;
    logic [1:0]                                      res_drop;
    logic                                            commit;
    logic [1:0]                                      res_taken;
    logic [1:0][3:0]                                 res_kind;
    nwl_ecc_evt_t [STEP_COUNT-1:0][ENGINE_COUNT-1:0] ecc;
  } tb_evt_t;

  // Error of a table read answer, with the step of its request
  typedef struct {
    nwl_ecc_evt_t evt;
    int           step;
  } tbl_error_t;

  typedef struct {
    int bank;
    int due;
    bit is_exit;
  } packet_t;

  cfg_model                       model;
  int                             errors;
  int                             cyc;

  // Stimulus controls
  bit                             traffic_on;
  bit         [              1:0] traffic_banks;
  bit                             events_on;
  tb_evt_t                        next_evt;
  tb_evt_t                        access_evt;
  bit                             access_evt_armed;
  bit                             commit_in_access;  // first access cycle only
  bit                             commit_in_setup;
  int                             commit_cycle;
  packet_t                        pending                                      [           $];

  // APB transfer in progress, as seen by the monitor
  bit                             model_busy;
  bit         [             12:0] busy_cmd;
  int                             busy_waits;
  bit                             request_expected;
  bit                             request_seen;

  // Response expected for the transfer in its setup phase
  bit         [             31:0] setup_read;
  int                             setup_verdict;
  bit                             setup_check_ok;
  bit                             after_reset;
  bit                             reset_last;
  bit                             reset_setup;

  // Last sampled APB result
  logic                           s_pready;
  logic       [             31:0] s_prdata;
  logic                           s_pslverr;

  // Stage read answers by cycle, and the entries the check has read
  bit         [TBL_DATA_BITS-1:0] responses                                    [int];
  tbl_error_t                     response_errors                              [int];
  bit                             table_ecc_on;
  bit                             traffic_with_table;
  int                             wraps_seen;
  int                             cmd_ecc_kind;
  bit                             busy_uncorr;
  bit         [             31:0] setup_window                                 [   COUNT_LAG];
  int                             setup_counter;
  int                             ecc_log_writes;
  int                             log_clear_hits;
  int                             log_priority_hits;
  int                             two_result_cycles;
  int                             uncorr_cmd_reads;
  int                             check_reads                                  [int];
  int                             check_uncorr_key;

  // Register lists
  logic       [             11:0] mapped_list                                  [           $];
  logic       [             11:0] ro_list                                      [           $];

  // Coverage of the checks
  int                             reject_count                                 [CMD_VERDICTS];
  int                             accept_count                                 [           3] [2];
  int                             reason_count                                 [           8];
  int                             set_and_clear;
  int                             first_cycle_access;
  int                             reset_completions;
  int                             reset_answers;
  int                             last_cycle_answers;
  int                             wait_limit_reads;
  int                             checks_done;
  int                             check_refusals;
  int                             corner_count                                 [string];
  int                             last_reason;

  // ===========================================================================
  // Error reporting
  // ===========================================================================
  function automatic void fail(string message);
    count_error(errors, ERROR_PRINTS, $sformatf("ERROR cycle %0d: %s", cyc, message));
  endfunction

  function automatic void corner(string name);
    if (!corner_count.exists(name)) corner_count[name] = 0;
    corner_count[name]++;
  endfunction

  // ===========================================================================
  // Microcode read errors
  // ===========================================================================
  // Kind 1 corrected, 2 uncorrectable, 3 both flags, which counts as
  // uncorrectable
  function automatic nwl_ecc_evt_t random_error(int kind);
    nwl_ecc_evt_t evt;
    evt.corrected     = (kind != 2);
    evt.uncorrectable = (kind != 1);
    evt.chunk         = 3'(rnd_range(0, 5));
    evt.bank          = 1'(rnd());
    evt.index         = 4'(rnd());
    return evt;
  endfunction

  function automatic bit is_error(nwl_ecc_evt_t evt);
    return evt.corrected || evt.uncorrectable;
  endfunction

  // ECC_LOG value from the field table of the register description
  function automatic bit [18:0] log_value(nwl_ecc_evt_t evt, bit table_read, int engine, int step);
    bit [18:0] value = '0;
    value[0]     = 1'b1;
    value[1]     = evt.uncorrectable;
    value[2]     = table_read;
    value[3]     = table_read ? 1'b0 : 1'(engine);
    value[4]     = evt.bank;
    value[11:8]  = 4'(step);
    value[15:12] = evt.index;
    value[18:16] = evt.chunk;
    return value;
  endfunction

  // ===========================================================================
  // Background stimulus and fake stage, driven at the falling edge
  // ===========================================================================
  task automatic drive_background();
    tb_evt_t evt;
    int      dec_count    [2];
    int      engine;
    int      count;
    bit      table_access;

    evt = next_evt;
    if (events_on) begin
      if (rnd() % 4 == 0) evt.rx.starts = 3'(rnd());
      if (rnd() % 16 == 0) evt.rx.fifo_drop = 3'(rnd());
      if (rnd() % 16 == 0) evt.rx.start_drop = 3'(rnd());
      if (rnd() % 16 == 0) evt.rx.open_start = 1'b1;
      if (rnd() % 16 == 0) evt.rx.wait_timeout = 1'b1;
      if (rnd() % 16 == 0) evt.rx.orphan = 4'(rnd_range(0, 8));
      if (rnd() % 16 == 0) evt.res_drop = 2'(rnd_range(0, 2));
      if (rnd() % 64 == 0) evt.commit = 1'b1;
      // Lane 1 is taken only with lane 0
      if (rnd() % 3 == 0) begin
        evt.res_taken   = (rnd() % 2 == 0) ? 2'b11 : 2'b01;
        evt.res_kind[0] = 4'(rnd_range(0, KIND_COUNT - 1));
        evt.res_kind[1] = (rnd() % 4 == 0) ? evt.res_kind[0] : 4'(rnd_range(0, KIND_COUNT - 1));
      end
      if (rnd() % 8 == 0) begin
        repeat (rnd_range(
            1, 3
        )) begin
          int step = rnd_range(0, STEPS - 1);
          int engine = rnd_range(0, ENGINE_COUNT - 1);
          evt.ecc[step][engine] = random_error(rnd_range(1, 3));
        end
      end
    end
    if (access_evt_armed && psel && penable) begin
      evt.rx           = evt.rx | access_evt.rx;
      evt.res_drop     = evt.res_drop | access_evt.res_drop;
      evt.commit       = evt.commit | access_evt.commit;
      evt.res_taken    = evt.res_taken | access_evt.res_taken;
      evt.res_kind     = evt.res_kind | access_evt.res_kind;
      evt.ecc          = evt.ecc | access_evt.ecc;
      access_evt_armed = 1'b0;
    end
    if (commit_in_access && psel && penable) begin
      evt.commit       = 1'b1;
      commit_in_access = 1'b0;
    end
    if (commit_in_setup && psel && !penable) evt.commit = 1'b1;
    if (cyc == commit_cycle) evt.commit = 1'b1;
    rx_evt   = evt.rx;
    res_drop = evt.res_drop;
    commit   = evt.commit;
    // Lanes not taken are valid with ready low, or ready is high alone
    if (evt.res_taken != 2'b00) begin
      res_valid = evt.res_taken;
      res_ready = 1'b1;
    end else begin
      res_ready = 1'(rnd() % 2);
      res_valid = res_ready ? 2'b00 : (rnd() % 2 == 0) ? 2'b01 : 2'b11;
    end
    res_kind = evt.res_kind;
    ecc_evt = evt.ecc;
    next_evt = '{default: '0};

    // Stamped packets. Stamps go only to a bank in use in the block, so a
    // free bank gets none while a table access to it may be under way.
    table_access = model.cmd_pending || model.check_running(cyc) ||
        (psel && pwrite &&
         ({paddr[11:2], 2'b00} == REG_CMD || {paddr[11:2], 2'b00} == REG_CHECK_CTRL));
    inflight_inc = '0;
    if (traffic_on) begin
      for (int bank = 0; bank < 2; bank++) begin
        if (table_access && !model.in_use(bank, cyc)) continue;
        if (traffic_banks[bank] && rnd() % 100 < (bank == 0 ? 25 : 8)) begin
          count = rnd_range(0, 3);
          inflight_inc[bank] = 3'(count);
          for (int packet = 0; packet < count; packet++) begin
            pending.push_back('{bank: bank, due: cyc + rnd_range(1, MAX_LIFETIME),
                              is_exit: (rnd() % 4 != 0)});
          end
        end
      end
    end

    // Drops and exits of earlier packets
    dec_count  = '{0, 0};
    engine     = int'(rnd() % ENGINE_COUNT);
    exit_valid = '0;
    exit_bank  = ENGINE_COUNT'(rnd());
    begin
      int index = 0;
      int exits = 0;
      while (index < pending.size()) begin
        if (pending[index].due <= cyc) begin
          if (!pending[index].is_exit && dec_count[pending[index].bank] < 7) begin
            dec_count[pending[index].bank]++;
            pending.delete(index);
            continue;
          end
          if (pending[index].is_exit && exits < ENGINE_COUNT) begin
            exit_valid[engine] = 1'b1;
            exit_bank[engine]  = 1'(pending[index].bank);
            engine             = (engine + 1) % ENGINE_COUNT;
            exits++;
            pending.delete(index);
            continue;
          end
        end
        index++;
      end
    end
    inflight_dec[0] = 3'(dec_count[0]);
    inflight_dec[1] = 3'(dec_count[1]);

    // Read data only in the answer cycle, noise otherwise
    for (int word = 0; word < TBL_DATA_BITS / 32; word++) begin
      tbl_rdata[word*32+:32] = rnd();
    end
    tbl_ecc = '0;
    if (responses.exists(cyc)) begin
      tbl_rdata = responses[cyc];
      responses.delete(cyc);
    end
    if (response_errors.exists(cyc)) begin
      tbl_ecc = response_errors[cyc].evt;
      if (traffic_with_table) begin
        ecc_evt[STEPS-1][ENGINE_COUNT-1] = random_error(rnd_range(1, 3));
        traffic_with_table = 1'b0;
      end
    end
    next_seq = rnd();
  endtask

  // ===========================================================================
  // Monitor, checker and model update, just before the rising edge
  // ===========================================================================
  function automatic void check_outputs();
    bit expected_done = model.commit_done();
    if (commit_done !== expected_done) begin
      fail($sformatf(
           "o_commit_done %0b, expected %0b%0s",
           commit_done,
           expected_done,
           after_reset ? " in the first cycle after reset" : ""
           ));
    end
    if (epoch !== model.epoch) fail($sformatf("o_epoch %0h, expected %0h", epoch, model.epoch));
    if (prog_ok !== (model.parse_en && model.committed[model.active()]))
      fail($sformatf(
           "o_prog_ok %0b, PARSE_EN %0b, active bank committed %0b",
           prog_ok,
           model.parse_en,
           model.committed[model.active()]
           ));
    if (irq !== |(model.irq_status & model.irq_enable)) begin
      fail($sformatf("o_irq %0b, status %0h enable %0h", irq, model.irq_status, model.irq_enable));
    end
    if (!model_busy) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int index = 0; index < PORTS; index++) begin
          int entry_key = table_key(T_PORT, bank, 0, index);
          if (model.port.exists(
                  entry_key
              ) && port_table[bank][index] !== model.port[entry_key]) begin
            fail($sformatf(
                 "port table bank %0d port %0d: %0h, expected %0h",
                 bank,
                 index,
                 port_table[bank][index],
                 model.port[entry_key]
                 ));
          end
        end
      end
    end
  endfunction

  function automatic void answer_read(int table_id, int entry_key, int bank, int step, int index,
                                      bit from_check);
    bit [TBL_DATA_BITS-1:0] data;
    int                     kind;
    if (table_id == T_UCODE) begin
      data = stage_entry(T_UCODE, entry_key);
    end else begin
      // Bits above the entry are noise, which the block must clear
      for (int word = 0; word < TBL_DATA_BITS / 32; word++) begin
        data[word*32+:32] = rnd();
      end
      data[TCAM_BITS-1:0] = stage_entry(T_TCAM, entry_key) & {TCAM_BITS{1'b1}};
    end
    responses[cyc+TBL_RD_LATENCY] = data;

    // Microcode read errors: corrected ones only on check reads, so that
    // the check result does not change
    if (table_id != T_UCODE) return;
    kind = 0;
    if (from_check) begin
      if (entry_key == check_uncorr_key) kind = 2;
      else if (table_ecc_on && rnd() % 8 == 0) kind = 1;
    end else if (cmd_ecc_kind >= 0) begin
      kind = cmd_ecc_kind;
      cmd_ecc_kind = -1;
    end else if (table_ecc_on && rnd() % 4 == 0) begin
      kind = rnd_range(1, 3);
    end
    if (kind != 0) begin
      tbl_error_t error;
      error.evt                           = random_error(kind);
      error.evt.bank                      = 1'(bank);
      error.evt.index                     = 4'(index);
      error.step                          = step;
      response_errors[cyc+TBL_RD_LATENCY] = error;
      if (!from_check) busy_uncorr = error.evt.uncorrectable;
    end
  endfunction

  function automatic void check_request();
    int table_id;
    int entry_key;
    if (tbl_req.valid !== 1'b1) return;
    if (model.in_use(int'(tbl_req.bank), cyc)) begin
      fail($sformatf("table request to bank %0d, which is in use", tbl_req.bank));
    end

    // Reads of the check
    if (!request_expected) begin
      if (!model.check_running(cyc)) begin
        fail("table request without an accepted CMD or a running check");
        return;
      end
      if (tbl_req.write !== 1'b0 || int'(tbl_req.bank) != model.check_bank
          || tbl_req.table_id == 2'(T_PORT)) begin
        fail($sformatf(
             "check request write %0b bank %0d table %0d",
             tbl_req.write,
             tbl_req.bank,
             tbl_req.table_id
             ));
        return;
      end
      entry_key = table_key(int'(tbl_req.table_id), int'(tbl_req.bank), int'(tbl_req.step),
                            int'(tbl_req.index));
      if (check_reads.exists(entry_key)) fail($sformatf("check read entry %0h twice", entry_key));
      check_reads[entry_key] = 1;
      answer_read(int'(tbl_req.table_id), entry_key, int'(tbl_req.bank), int'(tbl_req.step),
                  int'(tbl_req.index), 1'b1);
      return;
    end

    request_expected = 1'b0;
    request_seen     = 1'b1;
    table_id         = int'(busy_cmd[1:0]);
    if (tbl_req.table_id !== busy_cmd[1:0] || tbl_req.bank !== busy_cmd[2]
        || tbl_req.write !== busy_cmd[3] || tbl_req.step !== busy_cmd[7:4]
        || tbl_req.index !== busy_cmd[12:8]) begin
      fail($sformatf(
           "table request fields %0d/%0d/%0d/%0d/%0d for CMD %04h",
           tbl_req.table_id,
           tbl_req.bank,
           tbl_req.write,
           tbl_req.step,
           tbl_req.index,
           busy_cmd
           ));
    end
    entry_key = table_key(table_id, int'(busy_cmd[2]), int'(busy_cmd[7:4]), int'(busy_cmd[12:8]));
    if (busy_cmd[3]) begin
      if (tbl_req.wdata !== model.data_bits()) fail("table request write data differs from DATA");
      if (table_id == T_UCODE) stage_ucode[entry_key] = tbl_req.wdata[UCODE_BITS-1:0];
      else stage_tcam[entry_key] = tbl_req.wdata[TCAM_BITS-1:0];
    end else begin
      answer_read(table_id, entry_key, int'(busy_cmd[2]), int'(busy_cmd[7:4]), int'(busy_cmd[12:8]),
                  1'b0);
    end
  endfunction

  function automatic void complete_command();
    int table_id = int'(busy_cmd[1:0]);
    int entry_key = table_key(
        table_id,
        int'(busy_cmd[2]),
        table_id == T_PORT ? 0 : int'(busy_cmd[7:4]),
        int'(busy_cmd[12:8])
    );
    if (s_pslverr !== busy_uncorr) begin
      fail($sformatf(
           "CMD %04h completed with PSLVERR %0b, uncorrectable word %0b",
           busy_cmd,
           s_pslverr,
           busy_uncorr
           ));
    end
    if (busy_uncorr) uncorr_cmd_reads++;
    if (busy_waits < 1 || busy_waits > MAX_WAIT)
      fail($sformatf("CMD took %0d wait cycles", busy_waits));
    if (table_id != T_PORT && !request_seen)
      fail($sformatf("no table request for CMD %04h", busy_cmd));
    model.execute(busy_cmd);
    if (busy_cmd[3] && table_id == T_UCODE && (!stage_ucode.exists(
            entry_key
        ) || stage_ucode[entry_key] !== model.ucode[entry_key])) begin
      fail($sformatf("microcode entry %0h stored wrongly", entry_key));
    end
    if (busy_cmd[3] && table_id == T_TCAM && (!stage_tcam.exists(
            entry_key
        ) || stage_tcam[entry_key] !== model.tcam[entry_key])) begin
      fail($sformatf("transition entry %0h stored wrongly", entry_key));
    end
    accept_count[table_id][busy_cmd[3]]++;
    model_busy        = 1'b0;
    model.cmd_pending = 1'b0;
    request_expected  = 1'b0;
  endfunction

  // Setup phase: the read data is taken before the strobe of the cycle, and
  // the CMD and check start verdicts after it
  function automatic void setup_phase(bit read_only);
    bit [12:0] value;
    if (read_only) begin
      setup_read    = model.read(paddr);
      setup_counter = cfg_model::counter_index(paddr);
      if (setup_counter >= 0) begin
        foreach (setup_window[age]) setup_window[age] = model.counter_hist[setup_counter][age];
      end
      return;
    end
    if (!pwrite) return;
    if ({paddr[11:2], 2'b00} == REG_CMD) begin
      value         = model.cmd_merge(pwdata, pstrb);
      setup_verdict = model.cmd_check(value);
      if (setup_verdict == CMD_ACCEPT) begin
        model.cmd_pending = 1'b1;
        // A step table read may leave in the first access cycle
        busy_cmd          = value;
        busy_uncorr       = 1'b0;
        request_expected  = (value[1:0] != 2'(T_PORT));
        request_seen      = 1'b0;
        // Marked as written at acceptance
        if (value[3]) begin
          model.committed[value[2]] = 1'b0;
          model.checked[value[2]] = 1'b0;
          model.image_verdict[value[2]].known = 1'b0;
        end
      end
    end
    if ({paddr[11:2], 2'b00} == REG_CHECK_CTRL && pstrb[0] && pwdata[0]) begin
      setup_check_ok = model.check_allowed();
      if (setup_check_ok) begin
        bit complete;
        model.check_start  = cyc + 1;
        model.check_bank   = model.shadow();
        model.check_done   = 1'b0;
        model.next_crc     = model.image_crc(model.check_bank, complete);
        model.next_verdict = model.image_verdict[model.check_bank];
        if (!complete || !model.next_verdict.known) begin
          fail("check started on an image the test did not write in full");
        end
        check_reads.delete();
      end else begin
        check_refusals++;
      end
    end else begin
      setup_check_ok = 1'b1;
    end
  endfunction

  function automatic void check_apb(inout bit [IRQ_BITS-1:0] clear, inout bit [IRQ_BITS-1:0] set);
    bit [31:0] expected;
    bit [12:0] value;
    int        verdict;

    if (!(psel && penable)) return;

    if (model_busy) begin
      if (s_pready) begin
        complete_command();
      end else begin
        busy_waits++;
      end
      return;
    end

    // First access cycle
    if (!cfg_model::mapped(paddr)) begin
      if (s_pready !== 1'b1 || s_pslverr !== 1'b1)
        fail($sformatf("unmapped %03h: no PSLVERR", paddr));
      if (!pwrite && s_prdata !== '0) fail($sformatf("unmapped %03h read %08h", paddr, s_prdata));
      set[IRQ_ADDR_ERR] = 1'b1;
      return;
    end
    if (!pwrite) begin
      expected = setup_read;
      if (setup_counter >= 0) begin
        bit in_window = 1'b0;
        foreach (setup_window[age]) in_window |= (s_prdata === setup_window[age]);
        if (in_window) expected = s_prdata;
      end
      if (s_pready !== 1'b1 || s_pslverr !== 1'b0 || s_prdata !== expected) begin
        fail($sformatf(
             "read %03h: %08h ready %0b err %0b, expected %08h",
             paddr,
             s_prdata,
             s_pready,
             s_pslverr,
             expected
             ));
      end
      return;
    end
    if ({paddr[11:2], 2'b00} == REG_CHECK_CTRL) begin
      if (s_pready !== 1'b1 || s_pslverr !== !setup_check_ok) begin
        fail($sformatf(
             "CHECK_CTRL write: ready %0b err %0b, expected err %0b",
             s_pready,
             s_pslverr,
             !setup_check_ok
             ));
      end
      if (!setup_check_ok) set[IRQ_TBL_ERR] = 1'b1;
      return;
    end
    if ({paddr[11:2], 2'b00} != REG_CMD) begin
      if (s_pready !== 1'b1 || s_pslverr !== 1'b0)
        fail($sformatf("write %03h: wait or PSLVERR", paddr));
      clear = model.write(paddr, pwdata, pstrb);
      return;
    end

    // Table command
    value   = model.cmd_merge(pwdata, pstrb);
    verdict = setup_verdict;
    reject_count[verdict]++;
    if (verdict != CMD_ACCEPT) begin
      if (s_pready !== 1'b1 || s_pslverr !== 1'b1) begin
        fail($sformatf("CMD %04h not rejected (reason %0d)", value, verdict));
      end
      set[IRQ_TBL_ERR] = 1'b1;
      return;
    end
    if (s_pready !== 1'b0) fail($sformatf("accepted CMD %04h without a wait cycle", value));
    model_busy = 1'b1;
    busy_waits = 1;
  endfunction

  // Access phase after reset of a transfer set up in the last reset cycle.
  // Only a CMD write or a check start leaves a trace, in TBL_ERR.
  function automatic void check_reset_access(inout bit [IRQ_BITS-1:0] set);
    bit [11:0] word;
    if (!(psel && penable)) return;
    word = {paddr[11:2], 2'b00};
    if (s_pready !== 1'b1 || s_pslverr !== 1'b1) begin
      fail($sformatf(
           "%0s %03h set up in the last reset cycle: ready %0b err %0b, expected both high",
           pwrite ? "write" : "read",
           paddr,
           s_pready,
           s_pslverr
           ));
    end
    last_cycle_answers++;
    if (!pwrite) return;
    if (word == REG_CMD) begin
      reject_count[CMD_IN_RESET]++;
      set[IRQ_TBL_ERR] = 1'b1;
    end
    if (word == REG_CHECK_CTRL && pstrb[0] && pwdata[0]) set[IRQ_TBL_ERR] = 1'b1;
  endfunction

  function automatic void finish_check(inout bit [IRQ_BITS-1:0] set);
    int bank = model.check_bank;
    bit pass = model.next_verdict.rule == 0;
    if (check_reads.size() != IMAGE_READS) begin
      fail($sformatf(
           "check read %0d step table entries, expected %0d", check_reads.size(), IMAGE_READS));
    end
    model.check_done          = 1'b1;
    model.check_crc           = model.next_crc;
    model.check_status        = '0;
    model.check_status[2]     = pass;
    model.check_status[3]     = 1'(bank);
    model.check_status[7:4]   = 4'(model.next_verdict.rule);
    model.check_status[11:8]  = 4'(model.next_verdict.step);
    model.check_status[16:12] = 5'(model.next_verdict.index);
    model.checked[bank]       = 1'b1;
    model.passed[bank]        = pass;
    model.bank_crc[bank]      = model.next_crc;
    set[IRQ_CHECK_DONE]       = 1'b1;
    checks_done++;
  endfunction

  function automatic void monitor();
    bit [IRQ_BITS-1:0] clear;
    bit [IRQ_BITS-1:0] set;
    bit                local_strobe;
    bit                setup;

    s_pready  = pready;
    s_prdata  = prdata;
    s_pslverr = pslverr;
    model.now = cyc;
    setup     = psel && !penable;

    if (rst_n !== 1'b1) begin
      // The first reset cycle still shows the flops. A transfer completing in
      // it is checked as usual, and reset then discards its effect.
      if (!reset_last) begin
        check_outputs();
        clear = '0;
        set   = '0;
        if (!model_busy) begin
          check_apb(clear, set);
        end else if (psel && penable && s_pready) begin
          if (s_pslverr !== 1'b0) fail("CMD completing in the first reset cycle with PSLVERR");
          reset_completions++;
        end
      end else if (pready !== reset_setup || pslverr !== reset_setup || irq !== 1'b0
                   || commit_done !== 1'b0) begin
        fail($sformatf(
             "outputs in reset: ready %0b err %0b irq %0b done %0b, set up in reset %0b",
             pready,
             pslverr,
             irq,
             commit_done,
             reset_setup
             ));
      end
      if (reset_last && reset_setup && psel && penable) reset_answers++;

      // A request may still show in the first reset cycle, where each stage
      // drops it in its own reset request register
      if (reset_last && tbl_req.valid !== 1'b0) fail("table request after the first reset cycle");
      // A setup phase in reset is answered with PSLVERR in the next cycle,
      // in reset or after it
      reset_last  = 1'b1;
      reset_setup = setup;
      model.reset();
      pending.delete();
      responses.delete();
      response_errors.delete();
      model_busy       = 1'b0;
      request_expected = 1'b0;
      after_reset      = 1'b1;
      return;
    end

    reset_last = 1'b0;
    model.age_counters();
    check_outputs();
    check_request();
    clear = '0;
    set   = '0;
    if (setup) setup_phase(1'b1);
    model.last_active[model.active()] = cyc;

    // Strobe, evaluated before the APB decisions of the cycle
    local_strobe = psel && penable && !model_busy && !reset_setup && pwrite
                 && {paddr[11:2], 2'b00} == REG_COMMIT_CTRL && pstrb[1] && pwdata[8];
    if (commit || local_strobe) begin
      int armed = int'(model.action);
      if (setup && pwrite && {paddr[11:2], 2'b00} == REG_CMD) corner("strobe in CMD setup");
      if (setup && pwrite && {paddr[11:2], 2'b00} == REG_CHECK_CTRL)
        corner("strobe in check setup");
      if (model.drain) corner("strobe in drain");
      if (commit && local_strobe) corner("two strobe sources");
      last_reason = model.strobe();
      reason_count[last_reason]++;
      if (last_reason != R_NONE) set[IRQ_COMMIT_REFUSED] = 1'b1;
      if (last_reason != R_NONE) model.counter[CNT_REFUSED]++;
      else if (armed == ACT_COMMIT) model.counter[CNT_COMMIT]++;
      else model.counter[CNT_REVERT]++;
    end

    if (setup) setup_phase(1'b0);
    if (reset_setup) check_reset_access(set);
    else check_apb(clear, set);
    reset_setup = 1'b0;
    after_reset = 1'b0;
    model.fresh = 1'b0;

    // Check end, seen from the next cycle
    if (cyc == model.check_start + CHECK_TIME - 1) finish_check(set);
    if (cyc == model.seq_due) model.commit_seq = next_seq;

    // Events of this cycle
    set[IRQ_WIN_DROP] |= rx_evt.fifo_drop != 0;
    set[IRQ_RES_DROP] |= res_drop != 0;
    set[IRQ_RX_BREAK] |= rx_evt.start_drop != 0 || rx_evt.open_start || rx_evt.wait_timeout;
    set[IRQ_ORPHAN] |= rx_evt.orphan != 0;

    model.counter[CNT_STARTS] += 32'(rx_evt.starts);
    model.counter[CNT_WIN_DROP] += 32'(rx_evt.fifo_drop);
    model.counter[CNT_START_DROP] += 32'(rx_evt.start_drop);
    model.counter[CNT_RES_DROP] += 32'(res_drop);
    model.counter[CNT_RX_BREAK] += 32'(rx_evt.open_start) + 32'(rx_evt.wait_timeout);
    model.counter[CNT_ORPHAN] += 32'(rx_evt.orphan);
    for (int lane = 0; lane < 2; lane++) begin
      if (res_valid[lane] && res_ready) begin
        model.counter[CNT_RESULTS]++;
        model.counter[CNT_KIND0+int'(res_kind[lane])]++;
      end
    end
    if (res_valid == 2'b11 && res_ready) two_result_cycles++;

    // Microcode read errors: traffic by step and engine, then the table read
    begin
      bit        found = 1'b0;
      bit [18:0] first = '0;
      int        errors_now = 0;
      for (int step = 0; step < STEPS; step++) begin
        for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
          nwl_ecc_evt_t evt = ecc_evt[step][engine];
          if (!is_error(evt)) continue;
          errors_now++;
          if (evt.uncorrectable) begin
            set[IRQ_ECC_UNCORR] = 1'b1;
            model.counter[CNT_ECC_UNCORR]++;
          end else begin
            set[IRQ_ECC_CORR] = 1'b1;
            model.counter[CNT_ECC_CORR]++;
          end
          if (!found) first = log_value(evt, 1'b0, engine, step);
          found = 1'b1;
        end
      end
      if (response_errors.exists(cyc)) begin
        tbl_error_t error = response_errors[cyc];
        errors_now++;
        if (error.evt.uncorrectable) set[IRQ_ECC_UNCORR] = 1'b1;
        else set[IRQ_ECC_CORR] = 1'b1;
        if (!found) first = log_value(error.evt, 1'b1, 0, error.step);
        found = 1'b1;
        response_errors.delete(cyc);
      end
      if (errors_now > 1) log_priority_hits++;
      if (model.log_clear) begin
        if (found) log_clear_hits++;
        model.ecc_log = '0;
      end
      model.log_clear = 1'b0;
      if (found && !model.ecc_log[0]) model.ecc_log = first;
    end

    for (int bank = 0; bank < 2; bank++) begin
      model.inflight[bank] += int'(inflight_inc[bank]) - int'(inflight_dec[bank]);
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        if (exit_valid[engine] && int'(exit_bank[engine]) == bank) model.inflight[bank]--;
      end
    end

    // Drain end, set in the cycle before o_commit_done rises
    if (model.drain && !model.in_use(model.shadow(), cyc + 1)) begin
      set[IRQ_DRAIN_DONE] = 1'b1;
      model.drain = 1'b0;
    end

    if (clear & set) set_and_clear++;
    model.irq_status = (model.irq_status & ~clear) | set;
  endfunction

  // Inputs change at the falling edge, outputs are sampled just before the rising edge
  always @(negedge clk) begin
    #1;
    drive_background();
    #3;
    monitor();
    cyc++;
  end

  task automatic cycle();
    @(negedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) cycle();
  endtask

  // ===========================================================================
  // APB driver
  // ===========================================================================
  task automatic apb_setup(logic [11:0] addr, bit write, logic [31:0] wdata, logic [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = write;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'(rnd());
  endtask

  task automatic apb_release();
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 12'(rnd());
    pwrite  = 1'(rnd());
    pwdata  = rnd();
    pstrb   = 4'(rnd());
  endtask

  task automatic apb_access(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int waits;
    apb_setup(addr, write, wdata, strb);
    cycle();
    commit_in_setup = 1'b0;
    penable = 1'b1;
    waits = 0;
    forever begin
      cycle();
      if (rst_n && s_pready === 1'b1) break;
      waits++;
      if (waits > ACCESS_LIMIT) begin
        fail($sformatf("APB access to %03h never completed", addr));
        break;
      end
    end
    rdata = s_prdata;
    slverr = s_pslverr;
    commit_in_access = 1'b0;
    apb_release();
    if (rnd() % 2 == 0) cycle();
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(addr, 1'b1, wdata, strb, rdata, slverr);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    logic slverr;
    apb_access(addr, 1'b0, rnd(), 4'h0, rdata, slverr);
  endtask

  task automatic reg_check(logic [11:0] addr, logic [31:0] expected);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if (rdata !== expected)
      fail($sformatf("read %03h: %08h, expected %08h", addr, rdata, expected));
  endtask

  // Every register, each read compared with the model by the monitor
  task automatic read_all();
    logic [31:0] rdata;
    foreach (mapped_list[index]) reg_read(mapped_list[index], rdata);
  endtask

  function automatic logic [31:0] cmd_value(int table_id, int bank, bit write, int step, int index);
    return {19'd0, 5'(index), 4'(step), write, 1'(bank), 2'(table_id)};
  endfunction

  task automatic command(int table_id, int bank, bit write, int step, int index,
                         logic [3:0] strb = 4'hF);
    reg_write(REG_CMD, cmd_value(table_id, bank, write, step, index), strb);
  endtask

  task automatic command_status(int table_id, int bank, bit write, int step, int index,
                                output logic slverr);
    logic [31:0] rdata;
    apb_access(REG_CMD, 1'b1, cmd_value(table_id, bank, write, step, index), 4'hF, rdata, slverr);
  endtask

  task automatic fill_data();
    for (int word = 0; word < DATA_WORDS; word++) begin
      reg_write(REG_DATA0 + 12'(4 * word), rnd());
    end
  endtask

  task automatic zero_data();
    for (int word = 0; word < DATA_WORDS; word++) begin
      reg_write(REG_DATA0 + 12'(4 * word), 32'h0);
    end
  endtask

  task automatic read_data_regs();
    logic [31:0] rdata;
    for (int word = 0; word < DATA_WORDS; word++) begin
      reg_read(REG_DATA0 + 12'(4 * word), rdata);
    end
  endtask

  function automatic bit pending_after(int bank, int cycle);
    foreach (pending[index]) begin
      if (pending[index].bank == bank && pending[index].is_exit && pending[index].due > cycle)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drain();
    traffic_on = 1'b0;
    while (pending.size() != 0) cycle();
    idle(2);
  endtask

  task automatic reset_block(int cycles);
    rst_n = 1'b0;
    apb_release();
    idle(cycles);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Table replacement helpers
  // ===========================================================================
  localparam int IMG_BLANK = 0;
  localparam int IMG_WORD = 1;
  localparam int IMG_REACH = 2;

  // Port 0 starts at word 5, which IMG_WORD makes valid. Port 2 starts at
  // word 7, which is never valid, so IMG_REACH fails rule 1 at step 0 index 7.
  localparam logic [31:0] PORT0_WORD5 = 32'h0000_000B;
  localparam logic [31:0] PORT2_WORD7 = 32'h0000_000F;
  localparam logic [31:0] WORD_VALID = 32'h0000_0001;

  bit image_base[2];

  task automatic write_entry(int table_id, int bank, int step, int index, logic [31:0] word0);
    logic slverr;
    reg_write(REG_DATA0, word0);
    command_status(table_id, bank, 1'b1, step, index, slverr);
    if (slverr) fail($sformatf("image write to bank %0d rejected", bank));
  endtask

  // Every entry is written once per bank, then only the three that differ
  task automatic write_image(int bank, int kind);
    logic slverr;
    zero_data();
    if (!image_base[bank]) begin
      for (int index = 0; index < PORTS; index++) begin
        command_status(T_PORT, bank, 1'b1, 0, index, slverr);
        if (slverr) fail("image write rejected");
      end
      for (int step = 0; step < STEPS; step++) begin
        for (int index = 0; index < UCODE_WORDS; index++) begin
          command_status(T_UCODE, bank, 1'b1, step, index, slverr);
          if (slverr) fail("image write rejected");
        end
        for (int index = 0; index < TCAM_ENTRIES; index++) begin
          command_status(T_TCAM, bank, 1'b1, step, index, slverr);
          if (slverr) fail("image write rejected");
        end
      end
      image_base[bank] = 1'b1;
    end
    write_entry(T_PORT, bank, 0, 0, kind == IMG_WORD ? PORT0_WORD5 : 32'h0);
    write_entry(T_PORT, bank, 0, 2, kind == IMG_REACH ? PORT2_WORD7 : 32'h0);
    write_entry(T_UCODE, bank, 0, 5, kind == IMG_WORD ? WORD_VALID : 32'h0);
    reg_write(REG_DATA0, 32'h0);
    model.image_verdict[bank] = '{
        known: 1'b1,
        rule: kind == IMG_REACH ? 1 : 0,
        step: 0,
        index: kind == IMG_REACH ? 7 : 0
    };
  endtask

  task automatic arm(int action);
    reg_write(REG_COMMIT_CTRL, 32'(action));
  endtask

  task automatic local_strobe();
    reg_write(REG_COMMIT_CTRL, STROBE | 32'(rnd() % 4), 4'(rnd()) | 4'h2);
  endtask

  task automatic start_check(output logic slverr);
    logic [31:0] rdata;
    apb_access(REG_CHECK_CTRL, 1'b1, 32'h1, 4'hF, rdata, slverr);
  endtask

  task automatic wait_check();
    while (cyc < model.check_start + CHECK_TIME) cycle();
  endtask

  // Check of the shadow bank, then COMMIT with the given CRC
  task automatic check_bank(output bit [31:0] crc);
    logic slverr;
    start_check(slverr);
    if (slverr) fail("check start refused");
    wait_check();
    crc = model.check_crc;
  endtask

  task automatic wait_commit_done();
    int limit = cyc + 2000;
    while (commit_done !== 1'b1 && cyc < limit) cycle();
    if (commit_done !== 1'b1) fail("drain never ended");
  endtask

  task automatic status_check(int action, int reason);
    logic [31:0] expected;
    expected = 32'h1 | (reason == R_NONE ? 32'h2 : 32'h0) | 32'(action << 2) | 32'(reason << 4);
    reg_check(REG_COMMIT_STATUS, expected);
  endtask

  // ===========================================================================
  // Register tests
  // ===========================================================================
  // Values from the register map, independent of the model
  task automatic check_reset_values(logic [31:0] irq_status);
    reg_check(REG_ID, ID_VALUE);
    reg_check(REG_VERSION, VERSION_VALUE);
    reg_check(REG_CTRL, 32'h0);
    reg_check(REG_STATUS, 32'h2);
    reg_check(REG_IRQ_STATUS, irq_status);
    reg_check(REG_IRQ_ENABLE, 32'h0);
    reg_check(REG_EPOCH, 32'h0);
    reg_check(REG_INFLIGHT, 32'h0);
    reg_check(REG_COMMIT_STATUS, 32'h0);
    reg_check(REG_COMMIT_SEQ, 32'h0);
    reg_check(REG_BANK_STATUS, 32'h2);
    reg_check(REG_COMMIT_CRC, 32'h0);
    reg_check(REG_COMMIT_CTRL, 32'h0);
    reg_check(REG_CHECK_CTRL, 32'h0);
    reg_check(REG_CHECK_STATUS, 32'h0);
    reg_check(REG_CHECK_CRC, 32'h0);
    reg_check(REG_CMD, 32'h0);
    for (int word = 0; word < DATA_WORDS; word++) reg_check(REG_DATA0 + 12'(4 * word), 32'h0);
    for (int index = 0; index < COUNTER_COUNT; index++) reg_check(counter_reg(index), 32'h0);
    reg_check(REG_ECC_LOG, 32'h0);
  endtask

  task automatic test_reset_values();
    check_reset_values(32'h0);

    // Byte offset ignored
    for (int offset = 1; offset < 4; offset++) reg_check(REG_ID + 12'(offset), ID_VALUE);
  endtask

  task automatic test_ro_writes();
    foreach (ro_list[index]) begin
      reg_write(ro_list[index], rnd(), 4'(rnd()));
      reg_write(ro_list[index], 32'hFFFF_FFFF);
    end
    // CHECK_CTRL with START clear does nothing
    reg_write(REG_CHECK_CTRL, 32'hFFFF_FFFE);
    reg_write(REG_CHECK_CTRL, 32'h1, 4'hE);
    read_all();
  endtask

  task automatic test_pstrb();
    logic [11:0] rw_list[$];
    logic [31:0] rdata;
    rw_list = {REG_CTRL, REG_IRQ_ENABLE, REG_COMMIT_CRC, REG_COMMIT_CTRL};
    for (int word = 0; word < DATA_WORDS; word++) rw_list.push_back(REG_DATA0 + 12'(4 * word));
    repeat (300) begin
      logic [11:0] addr = rw_list[rnd()%rw_list.size()];
      reg_write(addr, rnd(), 4'(rnd()));
      reg_read(rw_list[rnd()%rw_list.size()], rdata);
    end
    reg_write(REG_CTRL, 32'h0);
    reg_write(REG_IRQ_ENABLE, 32'h0);
    arm(ACT_NONE);

    // CMD byte lanes, each write is also a command
    repeat (60) begin
      reg_write(REG_CMD, rnd(), 4'(rnd()));
      reg_read(REG_CMD, rdata);
    end
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic test_unmapped();
    logic [11:0] list   [$];
    logic [31:0] rdata;
    logic        slverr;
    foreach (REG_UNMAPPED[index]) list.push_back(REG_UNMAPPED[index]);
    list.push_back(12'h400);
    list.push_back(12'h07F);
    list.push_back(12'h0B5);
    repeat (20) begin
      logic [11:0] addr = 12'(rnd());
      if (!cfg_model::mapped(addr)) list.push_back(addr);
    end
    foreach (list[index]) begin
      apb_access(list[index], 1'b0, 32'h0, 4'h0, rdata, slverr);
      if (!slverr || rdata !== '0) fail($sformatf("unmapped read %03h", list[index]));
      apb_access(list[index], 1'b1, rnd(), 4'hF, rdata, slverr);
      if (!slverr) fail($sformatf("unmapped write %03h", list[index]));
    end
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_ADDR_ERR));
    read_all();
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_check(REG_IRQ_STATUS, 32'h0);
  endtask

  task automatic round_trip(int table_id, int count);
    int limit = table_id == T_UCODE ? UCODE_WORDS : table_id == T_TCAM ? TCAM_ENTRIES : PORTS;
    int written[$];
    repeat (count) begin
      int bank = int'(rnd() % 2);
      int step = table_id == T_PORT ? int'(rnd() % 16) : int'(rnd() % STEPS);
      int index = int'(rnd() % limit);
      fill_data();
      command(table_id, bank, 1'b1, step, index);
      written.push_back((bank << 16) | (step << 8) | index);
      if (rnd() % 2 == 0) begin
        int pick = written[rnd()%written.size()];
        fill_data();
        command(table_id, pick >> 16, 1'b0, (pick >> 8) & 15, pick & 255);
        read_data_regs();
      end
    end
    foreach (written[entry]) begin
      fill_data();
      command(table_id, written[entry] >> 16, 1'b0, (written[entry] >> 8) & 15,
              written[entry] & 255);
      read_data_regs();
    end
  endtask

  // Bank 1 is the shadow bank after reset, bank 0 the active one
  task automatic test_tables();
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < PORTS; index++) begin
        fill_data();
        command(T_PORT, bank, 1'b1, 0, index);
      end
    end
    round_trip(T_UCODE, 40);
    round_trip(T_TCAM, 40);
    round_trip(T_PORT, 30);

    // Reads of entries never written return the stage contents
    repeat (6) begin
      fill_data();
      command(T_UCODE, 1, 1'b0, int'(rnd() % STEPS), int'(rnd() % UCODE_WORDS));
      read_data_regs();
      fill_data();
      command(T_TCAM, 1, 1'b0, int'(rnd() % STEPS), int'(rnd() % TCAM_ENTRIES));
      read_data_regs();
    end
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic test_rejects();
    logic [31:0] rdata;
    logic        slverr;
    // Illegal commands
    command(3, 1, 1'b1, 0, 0);
    command(3, 1, 1'b0, 2, 3);
    for (int step = STEPS; step < 16; step++) begin
      command(T_UCODE, 1, 1'b1, step, 0);
      command(T_TCAM, 1, 1'b0, step, 5);
    end
    for (int index = UCODE_WORDS; index < 32; index += 5) command(T_UCODE, 1, 1'b1, 3, index);
    for (int index = PORTS; index < 32; index += 3) command(T_PORT, 1, 1'b1, 0, index);
    command(T_PORT, 1, 1'b0, 15, 2);
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_TBL_ERR));
    read_data_regs();
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_TBL_ERR));

    // Active bank, reads and writes alike, with or without parsing
    for (int parse = 0; parse < 2; parse++) begin
      reg_write(REG_CTRL, 32'(parse));
      for (int table_id = 0; table_id < 3; table_id++) begin
        command_status(table_id, 0, 1'b1, 1, 1, slverr);
        if (!slverr) fail("CMD write to the active bank accepted");
        command_status(table_id, 0, 1'b0, 1, 1, slverr);
        if (!slverr) fail("CMD read of the active bank accepted");
        command_status(table_id, 1, 1'b0, 1, 1, slverr);
        if (slverr) fail($sformatf("CMD read of the shadow bank rejected, PARSE_EN %0d", parse));
      end
    end
    reg_write(REG_CTRL, 32'h0);
    reg_write(REG_IRQ_STATUS, IRQ_ALL);

    // Packets in flight in either bank
    traffic_on = 1'b1;
    idle(20);
    repeat (80) begin
      int table_id = int'(rnd() % 3);
      fill_data();
      command(table_id, int'(rnd() % 2), 1'(rnd()), int'(rnd() % STEPS), int'(rnd() % PORTS));
      if (rnd() % 4 == 0) reg_read(REG_INFLIGHT, rdata);
      if (rnd() % 4 == 0) reg_read(REG_BANK_STATUS, rdata);
      idle(rnd_range(0, 30));
    end
    drain();

    // Bank 1 alone in flight
    traffic_banks = 2'b10;
    traffic_on    = 1'b1;
    repeat (30) begin
      while (model.inflight[1] == 0) cycle();
      command(int'(rnd() % 3), 1, 1'(rnd()), int'(rnd() % STEPS), int'(rnd() % PORTS));
    end
    drain();
    traffic_banks = 2'b11;
    reg_check(REG_INFLIGHT, 32'h0);
    read_data_regs();
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic test_interrupts();
    bit [IRQ_BITS-1:0] mask;
    logic [31:0] rdata;
    // Each event with its enable clear, then set
    for (int bit_index = IRQ_WIN_DROP; bit_index <= IRQ_COMMIT_REFUSED; bit_index++) begin
      case (bit_index)
        IRQ_WIN_DROP: next_evt.rx.fifo_drop = 3'd1;
        IRQ_RES_DROP: next_evt.res_drop = 2'd2;
        IRQ_RX_BREAK: next_evt.rx.wait_timeout = 1'b1;
        IRQ_ORPHAN:   next_evt.rx.orphan = 4'd8;
        default:      next_evt.commit = 1'b1;
      endcase
      idle(3);
      reg_check(REG_IRQ_STATUS, 32'(1 << bit_index));
      reg_write(REG_IRQ_ENABLE, 32'(1 << bit_index));
      idle(2);
      if (irq !== 1'b1) fail($sformatf("o_irq low with bit %0d set and enabled", bit_index));
      reg_write(REG_IRQ_ENABLE, 32'(~(1 << bit_index)));
      reg_write(REG_IRQ_STATUS, 32'(1 << bit_index));
      reg_check(REG_IRQ_STATUS, 32'h0);
    end
    next_evt.rx.start_drop = 3'd3;
    idle(1);
    next_evt.rx.open_start = 1'b1;
    idle(1);
    command(3, 1, 1'b0, 0, 0);
    reg_read(12'h200, rdata);
    reg_check(REG_IRQ_STATUS, 32'h13);
    reg_write(REG_IRQ_ENABLE, IRQ_ALL);

    // Clear with the byte lane off leaves the bits
    reg_write(REG_IRQ_STATUS, IRQ_ALL, 4'hE);
    reg_check(REG_IRQ_STATUS, 32'h13);

    // Event in the cycle of the clearing write
    for (int bit_index = IRQ_WIN_DROP; bit_index <= IRQ_COMMIT_REFUSED; bit_index++) begin
      access_evt = '{default: '0};
      case (bit_index)
        IRQ_WIN_DROP: access_evt.rx.fifo_drop = 3'd7;
        IRQ_RES_DROP: access_evt.res_drop = 2'd1;
        IRQ_RX_BREAK: access_evt.rx.start_drop = 3'd1;
        IRQ_ORPHAN:   access_evt.rx.orphan = 4'd1;
        default:      access_evt.commit = 1'b1;
      endcase
      access_evt_armed = 1'b1;
      reg_write(REG_IRQ_STATUS, IRQ_ALL);
      mask = IRQ_BITS'(1 << bit_index);
      reg_check(REG_IRQ_STATUS, 32'(mask));
      if (irq !== 1'b1) fail("o_irq low after an event met its clear");
      reg_write(REG_IRQ_STATUS, 32'(mask));
      reg_check(REG_IRQ_STATUS, 32'h0);
    end
    reg_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_counters();
    logic [31:0] rdata;
    events_on  = 1'b1;
    traffic_on = 1'b1;
    repeat (400) begin
      case (rnd() % 4)
        0: reg_read(counter_reg(int'(rnd() % COUNTER_COUNT)), rdata);
        1: reg_read(rnd() % 2 == 0 ? REG_IRQ_STATUS : REG_ECC_LOG, rdata);
        2: reg_write(rnd() % 2 == 0 ? REG_IRQ_STATUS : REG_ECC_LOG, rnd(), 4'(rnd()));
        default: idle(rnd_range(1, 8));
      endcase
    end
    events_on = 1'b0;
    drain();
    read_all();
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  // ===========================================================================
  // Commit, revert, drain and check tests
  // ===========================================================================
  // Expected COMMIT_STATUS, BANK_STATUS and CHECK_STATUS values are written out
  // from the register description, besides the model comparison of every read.
  task automatic test_refusals();
    bit   [31:0] crc;
    logic        slverr;
    reg_write(REG_IRQ_STATUS, IRQ_ALL);

    // Nothing armed, chip-wide and local strobe
    next_evt.commit = 1'b1;
    idle(2);
    status_check(ACT_NONE, R_NOT_ARMED);
    arm(3);
    reg_check(REG_COMMIT_CTRL, 32'h3);
    local_strobe();
    status_check(ACT_NONE, R_NOT_ARMED);
    reg_check(REG_COMMIT_CTRL, 32'h0);
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_COMMIT_REFUSED));

    // Bank 1 not checked, and never committed
    arm(ACT_COMMIT);
    reg_check(REG_COMMIT_CTRL, 32'h1);
    local_strobe();
    status_check(ACT_COMMIT, R_NOT_CHECKED);
    reg_check(REG_COMMIT_CTRL, 32'h0);
    arm(ACT_REVERT);
    next_evt.commit = 1'b1;
    idle(2);
    status_check(ACT_REVERT, R_NO_REVERT);
    reg_check(REG_EPOCH, 32'h0);

    // Blank image of bank 1 passes
    write_image(1, IMG_BLANK);
    reg_check(REG_BANK_STATUS, 32'h02);
    check_bank(crc);
    reg_check(REG_CHECK_STATUS, 32'h0000_000E);
    reg_check(REG_CHECK_CRC, crc);
    reg_check(REG_BANK_STATUS, 32'h42);
    if (model.irq_status[IRQ_CHECK_DONE] !== 1'b1) fail("CHECK_DONE not set");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_COMMIT_REFUSED) | 32'(1 << IRQ_CHECK_DONE));

    // Wrong CRC
    reg_write(REG_COMMIT_CRC, crc ^ 32'h0001_0000);
    arm(ACT_COMMIT);
    local_strobe();
    status_check(ACT_COMMIT, R_CRC_MISMATCH);

    // Failing image, then a write after the check clears CHECKED
    write_image(1, IMG_REACH);
    reg_check(REG_BANK_STATUS, 32'h02);
    check_bank(crc);
    reg_check(REG_CHECK_STATUS, 32'h0000_701A);
    reg_check(REG_BANK_STATUS, 32'h02);
    reg_write(REG_COMMIT_CRC, crc);
    arm(ACT_COMMIT);
    local_strobe();
    status_check(ACT_COMMIT, R_CHECK_FAILED);
    reg_check(REG_EPOCH, 32'h0);

    // Access busy: strobe in the access phase of an accepted CMD write
    arm(ACT_COMMIT);
    reg_write(REG_DATA0, 32'h0);
    commit_in_access = 1'b1;
    command_status(T_PORT, 1, 1'b1, 0, 2, slverr);
    if (slverr) fail("CMD write rejected");
    status_check(ACT_COMMIT, R_ACCESS_BUSY);
    model.image_verdict[1] = '{known: 1'b1, rule: 0, step: 0, index: 0};
    reg_check(REG_BANK_STATUS, 32'h02);
  endtask

  // Commit of bank 1, COMMIT during its drain, then REVERT during a drain
  task automatic test_commit_revert();
    bit   [31:0] crc;
    logic [31:0] rdata;
    logic        slverr;

    write_image(1, IMG_WORD);
    check_bank(crc);
    reg_check(REG_CHECK_STATUS, 32'h0000_000E);
    reg_write(REG_COMMIT_CRC, crc);
    reg_write(REG_CTRL, 32'h1);

    // Packets of bank 0 in flight hold the drain
    traffic_banks = 2'b01;
    traffic_on    = 1'b1;
    idle(30);
    while (!pending_after(0, cyc + 80)) cycle();
    arm(ACT_COMMIT);
    next_evt.commit = 1'b1;
    idle(1);
    traffic_banks = 2'b10;
    cycle();
    if (commit_done !== 1'b0) fail("o_commit_done high after an accepted strobe");
    status_check(ACT_COMMIT, R_NONE);
    reg_check(REG_EPOCH, 32'h101);
    reg_check(REG_BANK_STATUS, 32'h57);

    // COMMIT during the drain, REVERT of an uncommitted bank
    arm(ACT_COMMIT);
    local_strobe();
    status_check(ACT_COMMIT, R_BANK_IN_USE);
    arm(ACT_REVERT);
    local_strobe();
    status_check(ACT_REVERT, R_NO_REVERT);

    // The old bank cannot be written or checked while it drains
    command_status(T_PORT, 0, 1'b1, 0, 1, slverr);
    if (!slverr) fail("CMD write to the draining bank accepted");
    start_check(slverr);
    if (!slverr) fail("check of the draining bank started");
    traffic_banks = 2'b00;
    wait_commit_done();
    idle(1);
    reg_check(REG_BANK_STATUS, 32'h55);
    reg_read(REG_IRQ_STATUS, rdata);
    if (!rdata[IRQ_DRAIN_DONE]) fail("DRAIN_DONE not set after the drain");
    reg_write(REG_IRQ_STATUS, IRQ_ALL);

    // Bank 0 gets an image and is committed
    traffic_on = 1'b0;
    write_image(0, IMG_BLANK);
    check_bank(crc);
    reg_check(REG_CHECK_STATUS, 32'h0000_0006);
    reg_write(REG_COMMIT_CRC, crc);
    traffic_banks = 2'b10;
    traffic_on    = 1'b1;
    idle(30);
    while (!pending_after(1, cyc + 80)) cycle();
    arm(ACT_COMMIT);
    local_strobe();
    traffic_banks = 2'b01;
    status_check(ACT_COMMIT, R_NONE);
    reg_check(REG_EPOCH, 32'h002);
    reg_check(REG_BANK_STATUS, 32'h1E | 32'h60);

    // REVERT while bank 1 still drains
    if (commit_done !== 1'b0) fail("drain ended too early for the revert case");
    arm(ACT_REVERT);
    next_evt.commit = 1'b1;
    idle(2);
    status_check(ACT_REVERT, R_NONE);
    reg_check(REG_EPOCH, 32'h103);
    traffic_banks = 2'b10;
    wait_commit_done();
    reg_read(REG_IRQ_STATUS, rdata);
    if (!rdata[IRQ_DRAIN_DONE]) fail("DRAIN_DONE not set after the revert drain");
    traffic_on    = 1'b0;
    traffic_banks = 2'b11;
    drain();
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  // Rows of the ordering table that involve the strobe. Bank 1 is active and
  // bank 0 is the shadow bank, both committed.
  task automatic test_ordering();
    bit   [31:0] crc;
    logic [31:0] rdata;
    logic        slverr;
    bit          first_high;
    int          start;
    drain();
    wait_commit_done();
    preset_counter(CNT_COMMIT, 32'hFFFF_FFFF);
    preset_counter(CNT_REVERT, 32'hFFFF_FFFE);

    // Refused strobe in the setup cycle of a CMD write: the write is judged
    // as usual and accepted
    commit_in_setup = 1'b1;
    command_status(T_TCAM, 0, 1'b0, 3, 3, slverr);
    if (slverr) fail("CMD read rejected after a refused strobe in its setup cycle");
    status_check(ACT_NONE, R_NOT_ARMED);

    // Accepted strobe in the setup cycle of a CMD write: the bank it makes
    // active is rejected, and the other one is in use
    arm(ACT_REVERT);
    commit_in_setup = 1'b1;
    command_status(T_PORT, 0, 1'b0, 0, 1, slverr);
    if (!slverr) fail("CMD to the bank a strobe of its setup cycle makes active accepted");
    command_status(T_PORT, 1, 1'b0, 0, 1, slverr);
    if (!slverr) fail("CMD to the bank a strobe just released accepted");
    status_check(ACT_REVERT, R_NONE);
    wait_commit_done();

    // CMD write in the first cycle of a high o_commit_done
    arm(ACT_REVERT);
    local_strobe();
    status_check(ACT_REVERT, R_NONE);
    first_high = 1'b0;
    while (!first_high) begin
      cycle();
      first_high = commit_done === 1'b1;
    end
    apb_setup(REG_CMD, 1'b1, cmd_value(T_PORT, model.shadow(), 1'b0, 0, 4), 4'hF);
    cycle();
    penable = 1'b1;
    cycle();
    if (s_pslverr !== 1'b0) fail("CMD in the first cycle of o_commit_done rejected");
    while (s_pready !== 1'b1) cycle();
    apb_release();
    corner("CMD in the first cycle of o_commit_done");
    cycle();

    // Accepted strobe in the setup cycle of a check start refuses the start
    arm(ACT_REVERT);
    commit_in_setup = 1'b1;
    start_check(slverr);
    if (!slverr) fail("check start accepted with a strobe accepted in its setup cycle");
    status_check(ACT_REVERT, R_NONE);
    wait_commit_done();

    // Refused strobe in the setup cycle of a check start, then strobes in its
    // first access cycle and while it runs
    arm(ACT_NONE);
    commit_in_setup = 1'b1;
    start_check(slverr);
    if (slverr) fail("check start refused after a refused strobe in its setup cycle");
    start = model.check_start;
    arm(ACT_REVERT);
    status_check(ACT_NONE, R_NOT_ARMED);
    while (cyc < start + 300) cycle();
    next_evt.commit = 1'b1;
    idle(2);
    status_check(ACT_REVERT, R_ACCESS_BUSY);
    command_status(T_PORT, model.shadow(), 1'b0, 0, 0, slverr);
    if (!slverr) fail("CMD accepted while a check runs");
    start_check(slverr);
    if (!slverr) fail("second check start accepted while a check runs");
    wait_check();

    // Strobe in the first cycle of DONE: COMMIT judged on the new result. The
    // rewrite of an entry with its own value clears CHECKED and keeps the CRC.
    crc = model.check_crc;
    write_entry(T_UCODE, model.shadow(), 0, 5, WORD_VALID);
    reg_write(REG_DATA0, 32'h0);
    model.image_verdict[model.shadow()] = '{known: 1'b1, rule: 0, step: 0, index: 0};
    reg_check(REG_BANK_STATUS, 32'h2A);
    reg_write(REG_COMMIT_CRC, crc);
    arm(ACT_COMMIT);
    start_check(slverr);
    if (slverr) fail("check start refused");
    commit_cycle = model.check_start + CHECK_TIME;
    wait_check();
    idle(2);
    status_check(ACT_COMMIT, R_NONE);
    wait_commit_done();

    // Strobe at the first access cycle of a check start
    arm(ACT_REVERT);
    apb_setup(REG_CHECK_CTRL, 1'b1, 32'h1, 4'hF);
    cycle();
    penable = 1'b1;
    next_evt.commit = 1'b1;
    cycle();
    if (s_pslverr !== 1'b0) fail("check start refused");
    apb_release();
    idle(2);
    status_check(ACT_REVERT, R_ACCESS_BUSY);
    wait_check();

    // Strobe and arming write in one cycle: judged on the old arming
    arm(ACT_NONE);
    commit_in_access = 1'b1;
    arm(ACT_REVERT);
    status_check(ACT_NONE, R_NOT_ARMED);
    reg_check(REG_COMMIT_CTRL, 32'h2);
    arm(ACT_COMMIT);
    commit_in_access = 1'b1;
    arm(ACT_REVERT);
    reg_check(REG_COMMIT_CTRL, 32'h2);
    corner("strobe with an arming write");

    // Strobe and COMMIT_CRC write in one cycle compare the old value
    crc = model.bank_crc[model.shadow()];
    reg_write(REG_COMMIT_CRC, ~crc);
    arm(ACT_COMMIT);
    commit_in_access = 1'b1;
    reg_write(REG_COMMIT_CRC, crc);
    status_check(ACT_COMMIT, R_CRC_MISMATCH);

    // Chip-wide and local strobe in one cycle are one strobe
    rdata = {24'd0, model.epoch};
    arm(ACT_REVERT);
    commit_in_access = 1'b1;
    local_strobe();
    status_check(ACT_REVERT, R_NONE);
    if (model.epoch != 8'(rdata + 1)) fail("two strobe sources counted twice in the model");
    reg_check(REG_EPOCH, {23'd0, 1'(rdata + 1), 8'(rdata + 1)});
    wait_commit_done();
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    read_all();
    idle(COUNT_LAG);
    reg_read(counter_reg(CNT_COMMIT), rdata);
    if (rdata < 32'h1000) wraps_seen++;
    else fail($sformatf("CNT_COMMIT did not wrap: %08h", rdata));
    reg_read(counter_reg(CNT_REVERT), rdata);
    if (rdata < 32'h1000) wraps_seen++;
    else fail($sformatf("CNT_REVERT did not wrap: %08h", rdata));
  endtask

  // Reset in a drain and in a check, then a strobe and an APB access in the
  // first cycle after reset
  task automatic reset_then_strobe(bit in_check);
    logic [31:0] rdata;
    logic        slverr;
    if (in_check) begin
      start_check(slverr);
      if (slverr) fail("check start refused");
      idle(rnd_range(10, 400));
      corner("reset in a check");
    end else begin
      traffic_banks = (model.active() == 0) ? 2'b01 : 2'b10;
      traffic_on    = 1'b1;
      idle(20);
      arm(ACT_REVERT);
      local_strobe();
      idle(3);
      if (commit_done !== 1'b0) fail("no drain to cut");
      corner("reset in a drain");
    end
    rst_n = 1'b0;
    apb_release();
    idle(rnd_range(1, 3));
    rst_n = 1'b1;
    traffic_on = 1'b0;
    traffic_banks = 2'b11;
    next_evt.commit = 1'b1;
    apb_access(REG_BANK_STATUS, 1'b0, 32'h0, 4'h0, rdata, slverr);
    if (rdata !== 32'h2 || slverr) fail($sformatf("BANK_STATUS %08h after reset", rdata));
    reg_check(REG_COMMIT_STATUS, 32'h11);
    reg_check(REG_EPOCH, 32'h0);
    reg_check(REG_CHECK_STATUS, 32'h0);
    reg_check(REG_STATUS, 32'h2);
    first_cycle_access++;
  endtask

  task automatic test_reset_cases();
    bit [31:0] crc;
    reset_then_strobe(1'b1);
    // After reset bank 1 is the shadow bank again, and both banks hold images
    write_image(1, IMG_WORD);
    check_bank(crc);
    reg_write(REG_COMMIT_CRC, crc);
    arm(ACT_COMMIT);
    local_strobe();
    status_check(ACT_COMMIT, R_NONE);
    wait_commit_done();
    write_image(0, IMG_BLANK);
    check_bank(crc);
    reg_write(REG_COMMIT_CRC, crc);
    arm(ACT_COMMIT);
    local_strobe();
    wait_commit_done();
    reset_then_strobe(1'b0);
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  // ===========================================================================
  // Reset tests
  // ===========================================================================
  // Reset cut into a CMD access at the given cycle of its access phase
  task automatic cmd_with_reset(int table_id, bit write, int step, int index, int reset_cycle,
                                bit access_in_first_cycle, bit hold_in_reset);
    logic [31:0] rdata;
    logic        slverr;
    fill_data();
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_write(REG_IRQ_ENABLE, IRQ_ALL);
    next_evt.rx.orphan = 4'd1;
    idle(2);
    apb_setup(REG_CMD, 1'b1, cmd_value(table_id, model.shadow(), write, step, index), 4'hF);
    cycle();
    penable = 1'b1;
    repeat (reset_cycle) cycle();
    rst_n = 1'b0;
    if (hold_in_reset) cycle();
    apb_release();
    idle(3);
    if (access_in_first_cycle) begin
      // Read set up in the last reset cycle, refused in the first cycle after it
      apb_setup(REG_VERSION, 1'b0, 32'h0, 4'h0);
      cycle();
      rst_n   = 1'b1;
      penable = 1'b1;
      cycle();
      if (s_pready !== 1'b1 || s_pslverr !== 1'b1) fail("VERSION read set up in reset not refused");
      apb_release();
      cycle();
    end else begin
      rst_n = 1'b1;
      apb_access(REG_ID, 1'b0, 32'h0, 4'h0, rdata, slverr);
      if (rdata !== ID_VALUE || slverr) fail("APB read in the first cycle after reset failed");
    end
    first_cycle_access++;
  endtask

  task automatic test_reset();
    logic [31:0] rdata;
    logic        slverr;
    // Writes cut before they complete leave the entries as they were
    cmd_with_reset(T_TCAM, 1'b1, 6, 9, 0, 1'b0, 1'(rnd()));
    cmd_with_reset(T_TCAM, 1'b1, 6, 9, 1, 1'b1, 1'(rnd()));
    cmd_with_reset(T_UCODE, 1'b1, 2, 4, 1, 1'b0, 1'(rnd()));
    cmd_with_reset(T_PORT, 1'b1, 0, 5, 1, 1'b0, 1'(rnd()));
    cmd_with_reset(T_UCODE, 1'b0, 7, 7, 2, 1'b0, 1'(rnd()));
    cmd_with_reset(T_TCAM, 1'b0, 0, 31, 1, 1'b1, 1'(rnd()));

    // Writes completing in the first reset cycle leave the entries too
    cmd_with_reset(T_TCAM, 1'b1, 6, 9, 1, 1'b0, 1'b1);
    cmd_with_reset(T_PORT, 1'b1, 0, 5, 1, 1'b0, 1'b1);
    fill_data();
    command(T_TCAM, 1, 1'b0, 6, 9);
    read_data_regs();
    command(T_UCODE, 1, 1'b0, 2, 4);
    read_data_regs();
    command(T_PORT, 1, 1'b0, 0, 5);
    read_data_regs();

    // Write in the first cycle after reset
    reset_block(3);
    apb_access(REG_CTRL, 1'b1, 32'h1, 4'hF, rdata, slverr);
    reg_check(REG_CTRL, 32'h1);
    reset_block(2);
    read_all();
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // ===========================================================================
  // Transfers set up in reset
  // ===========================================================================
  typedef struct {
    logic [11:0] addr;
    bit          write;
    logic [31:0] wdata;
    logic [3:0]  strb;
    bit          table_error;
  } reset_transfer_t;

  reset_transfer_t reset_transfers[$];

  function automatic void add_reset_transfer(logic [11:0] addr, bit write, logic [31:0] wdata,
                                             logic [3:0] strb, bit table_error);
    reset_transfers.push_back('{addr, write, wdata, strb, table_error});
  endfunction

  // Writes with a visible effect, reads and unmapped addresses. table_error
  // marks those that set TBL_ERR from the last reset cycle.
  function automatic void build_reset_transfers();
    reset_transfers.delete();
    add_reset_transfer(REG_CTRL, 1'b1, 32'h1, 4'hF, 1'b0);
    add_reset_transfer(REG_IRQ_ENABLE, 1'b1, IRQ_ALL, 4'hF, 1'b0);
    add_reset_transfer(REG_IRQ_STATUS, 1'b1, IRQ_ALL, 4'hF, 1'b0);
    add_reset_transfer(REG_COMMIT_CTRL, 1'b1, 32'(ACT_COMMIT), 4'hF, 1'b0);
    add_reset_transfer(REG_COMMIT_CTRL, 1'b1, 32'(ACT_REVERT), 4'h1, 1'b0);
    add_reset_transfer(REG_COMMIT_CTRL, 1'b1, STROBE, 4'hF, 1'b0);
    add_reset_transfer(REG_COMMIT_CTRL, 1'b1, STROBE | 32'(ACT_COMMIT), 4'h2, 1'b0);
    add_reset_transfer(REG_COMMIT_CRC, 1'b1, 32'hA5C3_0F96, 4'hF, 1'b0);
    add_reset_transfer(REG_DATA0, 1'b1, 32'h1234_5678, 4'hF, 1'b0);
    add_reset_transfer(REG_DATA0 + 12'(4 * (DATA_WORDS - 1)), 1'b1, 32'hFFFF_FFFF, 4'h6, 1'b0);
    add_reset_transfer(REG_ECC_LOG, 1'b1, 32'h1, 4'hF, 1'b0);
    add_reset_transfer(REG_ID, 1'b1, 32'hFFFF_FFFF, 4'hF, 1'b0);
    add_reset_transfer(REG_CMD, 1'b1, cmd_value(T_PORT, 1, 1'b1, 0, 3), 4'hF, 1'b1);
    add_reset_transfer(REG_CMD, 1'b1, cmd_value(T_UCODE, 1, 1'b0, 4, 2), 4'hF, 1'b1);
    add_reset_transfer(REG_CMD, 1'b1, cmd_value(T_TCAM, 0, 1'b1, 0, 0), 4'h0, 1'b1);
    add_reset_transfer(REG_CHECK_CTRL, 1'b1, 32'h1, 4'hF, 1'b1);
    add_reset_transfer(REG_CHECK_CTRL, 1'b1, 32'h1, 4'hE, 1'b0);
    add_reset_transfer(REG_VERSION, 1'b0, 32'h0, 4'h0, 1'b0);
    add_reset_transfer(REG_STATUS, 1'b0, 32'h0, 4'h0, 1'b0);
    add_reset_transfer(REG_IRQ_STATUS, 1'b0, 32'h0, 4'h0, 1'b0);
    add_reset_transfer(REG_BANK_STATUS, 1'b0, 32'h0, 4'h0, 1'b0);
    add_reset_transfer(REG_DATA0 + 12'h8, 1'b0, 32'h0, 4'h0, 1'b0);
    add_reset_transfer(REG_CMD, 1'b0, 32'h0, 4'h0, 1'b0);
    add_reset_transfer(counter_reg(CNT_REFUSED), 1'b0, 32'h0, 4'h0, 1'b0);
    add_reset_transfer(REG_UNMAPPED[0], 1'b0, 32'h0, 4'h0, 1'b0);
    add_reset_transfer(12'h400, 1'b1, 32'hFFFF_FFFF, 4'hF, 1'b0);
  endfunction

  // One transfer from its setup phase in reset to its access phase, which
  // must complete at once with PSLVERR
  task automatic reset_transfer(reset_transfer_t transfer, bit last_cycle);
    apb_setup(transfer.addr, transfer.write, transfer.wdata, transfer.strb);
    cycle();
    if (last_cycle) rst_n = 1'b1;
    penable = 1'b1;
    cycle();
    if (s_pready !== 1'b1 || s_pslverr !== 1'b1) begin
      fail($sformatf(
           "%0s %03h set up in reset: ready %0b err %0b, expected both high",
           transfer.write ? "write" : "read",
           transfer.addr,
           s_pready,
           s_pslverr
           ));
    end
    apb_release();
  endtask

  // Reset of the given length with one transfer set up in reset cycle
  // setup_cycle, counted from 0
  task automatic reset_with_transfer(int cycles, int setup_cycle, reset_transfer_t transfer);
    bit last_cycle = (setup_cycle == cycles - 1);
    rst_n = 1'b0;
    apb_release();
    idle(setup_cycle);
    reset_transfer(transfer, last_cycle);
    if (!last_cycle) begin
      idle(cycles - setup_cycle - 2);
      rst_n = 1'b1;
    end
  endtask

  // Each transfer in each cycle of resets of one to five cycles. Afterwards
  // every register holds its reset value, and only a CMD write or a check
  // start set up in the last reset cycle leaves TBL_ERR.
  task automatic test_reset_transfers();
    logic [31:0] irq_expected;
    build_reset_transfers();
    foreach (reset_transfers[index]) begin
      for (int cycles = 1; cycles <= 5; cycles++) begin
        for (int setup_cycle = 0; setup_cycle < cycles; setup_cycle++) begin
          reset_with_transfer(cycles, setup_cycle, reset_transfers[index]);
          irq_expected = (setup_cycle == cycles - 1 && reset_transfers[index].table_error)
                       ? 32'(1 << IRQ_TBL_ERR) : 32'h0;
          if (rnd() % 2 == 0) idle(rnd_range(1, 3));
          check_reset_values(irq_expected);
          reg_write(REG_IRQ_STATUS, IRQ_ALL);
        end
      end
    end
  endtask

  // Transfers back to back through resets of two to five cycles, the last
  // set up in the last reset cycle when the length is odd
  task automatic test_reset_transfer_chains();
    reset_transfer_t transfer;
    logic [31:0] irq_expected;
    build_reset_transfers();
    for (int cycles = 2; cycles <= 5; cycles++) begin
      repeat (4) begin
        irq_expected = '0;
        rst_n = 1'b0;
        apb_release();
        for (int setup_cycle = 0; setup_cycle < cycles; setup_cycle += 2) begin
          transfer = reset_transfers[rnd()%reset_transfers.size()];
          reset_transfer(transfer, setup_cycle == cycles - 1);
          if (setup_cycle == cycles - 1 && transfer.table_error)
            irq_expected = 32'(1 << IRQ_TBL_ERR);
        end
        rst_n = 1'b1;
        check_reset_values(irq_expected);
        reg_write(REG_IRQ_STATUS, IRQ_ALL);
      end
    end
  endtask

  // Step table CMD read set up in the first cycle after reset, with PSEL low
  // through the reset. PREADY is low in the idle cycle after reset, which is
  // not a wait state, so the read must end at the wait limit and no later.
  task automatic test_cmd_after_reset();
    int   waits;
    logic slverr;
    for (int cycles = 1; cycles <= 3; cycles++) begin
      for (int table_id = T_UCODE; table_id <= T_TCAM; table_id++) begin
        int step = rnd_range(0, STEPS - 1);
        int index = rnd_range(0, table_id == T_UCODE ? UCODE_WORDS - 1 : TCAM_ENTRIES - 1);
        reset_block(cycles);
        apb_setup(REG_CMD, 1'b1, cmd_value(table_id, 1, 1'b0, step, index), 4'hF);
        cycle();
        penable = 1'b1;
        waits   = 0;
        forever begin
          cycle();
          if (s_pready === 1'b1) break;
          waits++;
          if (waits > ACCESS_LIMIT) begin
            fail("CMD read after reset never completed");
            break;
          end
        end
        slverr = s_pslverr;
        apb_release();
        if (slverr !== 1'b0)
          fail($sformatf("CMD read of table %0d after reset: PSLVERR", table_id));
        if (waits != MAX_WAIT) begin
          fail($sformatf(
               "CMD read of table %0d after reset: %0d wait states, expected %0d",
               table_id,
               waits,
               MAX_WAIT
               ));
        end else begin
          wait_limit_reads++;
        end
        read_data_regs();
        reg_check(REG_IRQ_STATUS, 32'h0);
      end
    end
    read_all();
  endtask

  // ===========================================================================
  // Counter and error log tests
  // ===========================================================================
  tb_evt_t pending_evt;

  // Reads after COUNT_LAG quiet cycles, so each difference is exact
  task automatic counter_delta(int index, int delta, string what);
    logic [31:0] value_before;
    logic [31:0] value_after;
    idle(COUNT_LAG);
    reg_read(counter_reg(index), value_before);
    next_evt = pending_evt;
    pending_evt = '{default: '0};
    idle(COUNT_LAG + 1);
    reg_read(counter_reg(index), value_after);
    if (value_after - value_before != 32'(delta))
      fail($sformatf(
           "%s: counter %0d moved by %0d, expected %0d",
           what,
           index,
           value_after - value_before,
           delta
           ));
  endtask

  // Loads a value into a counter of the block and of the model
  task automatic preset_counter(int index, bit [31:0] value);
    u_dut.u_cnt.cnt_r[index] = value;
    model.counter[index] = value;
    for (int age = 0; age < COUNT_LAG; age++) model.counter_hist[index][age] = value;
  endtask

  task automatic test_event_counters();
    logic [31:0] rdata;
    logic        slverr;
    idle(COUNT_LAG);

    // Two results in one cycle, of one kind and of two kinds
    for (int kind = 0; kind < KIND_COUNT; kind++) begin
      pending_evt = '{default: '0};
      pending_evt.res_taken = 2'b11;
      pending_evt.res_kind = {4'(kind), 4'(kind)};
      counter_delta(CNT_KIND0 + kind, 2, "two results of one kind");
      pending_evt = '{default: '0};
      pending_evt.res_taken = 2'b11;
      pending_evt.res_kind = {4'(kind), 4'((kind + 1) % KIND_COUNT)};
      counter_delta(CNT_RESULTS, 2, "two results");
      pending_evt = '{default: '0};
      pending_evt.res_taken = 2'b01;
      pending_evt.res_kind = {4'((kind + 3) % KIND_COUNT), 4'(kind)};
      counter_delta(CNT_KIND0 + kind, 1, "one result");
    end

    // Traffic read errors, several per cycle
    pending_evt = '{default: '0};
    pending_evt.ecc[0][0] = random_error(1);
    pending_evt.ecc[0][1] = random_error(1);
    pending_evt.ecc[11][1] = random_error(2);
    counter_delta(CNT_ECC_CORR, 2, "corrected traffic reads");
    pending_evt = '{default: '0};
    for (int step = 0; step < STEPS; step++) begin
      pending_evt.ecc[step][0] = random_error(2);
      pending_evt.ecc[step][1] = random_error(3);
    end
    counter_delta(CNT_ECC_UNCORR, 2 * STEPS, "uncorrectable traffic reads");
    pending_evt = '{default: '0};
    pending_evt.ecc[4][1] = random_error(3);
    counter_delta(CNT_ECC_CORR, 0, "read with both kinds of chunk error");

    // Strobes: refused, with nothing armed
    pending_evt = '{default: '0};
    pending_evt.commit = 1'b1;
    counter_delta(CNT_REFUSED, 1, "refused strobe");
    reg_write(REG_IRQ_STATUS, IRQ_ALL);

    // Wrap at 32 bits, and no clear by writes
    // The kind counters keep adding up to CNT_RESULTS
    begin
      bit [31:0] total = '0;
      for (int index = 0; index < COUNTER_COUNT; index++) begin
        if (index == CNT_RESULTS) continue;
        preset_counter(index, 32'hFFFF_FFFF - 32'(index % 3));
        if (index >= CNT_KIND0) total += 32'hFFFF_FFFF - 32'(index % 3);
      end
      preset_counter(CNT_RESULTS, total);
    end
    events_on = 1'b1;
    idle(300);
    events_on = 1'b0;
    repeat (3) begin
      next_evt.commit = 1'b1;
      idle(2);
    end
    idle(COUNT_LAG);
    // Accepted strobes wrap their counters in test_ordering
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      reg_read(counter_reg(index), rdata);
      if (index != CNT_COMMIT && index != CNT_REVERT) begin
        if (rdata < 32'h1000) wraps_seen++;
        else fail($sformatf("counter %0d did not wrap: %08h", index, rdata));
      end
      reg_write(counter_reg(index), 32'h0);
    end
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_write(REG_ECC_LOG, 32'h1);
    read_all();

    // Reset clears every counter
    reset_block(2);
    for (int index = 0; index < COUNTER_COUNT; index++) reg_check(counter_reg(index), 32'h0);
    reg_check(REG_ECC_LOG, 32'h0);
  endtask

  task automatic test_ecc_log();
    logic         [31:0] rdata;
    logic                slverr;
    nwl_ecc_evt_t        evt;
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_write(REG_ECC_LOG, 32'h1);
    reg_check(REG_ECC_LOG, 32'h0);

    // First error is kept
    evt = random_error(1);
    next_evt.ecc[5][1] = evt;
    idle(2);
    reg_check(REG_ECC_LOG, 32'(log_value(evt, 1'b0, 1, 5)));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_ECC_CORR));
    next_evt.ecc[2][0] = random_error(2);
    idle(2);
    reg_check(REG_ECC_LOG, 32'(log_value(evt, 1'b0, 1, 5)));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_ECC_CORR) | 32'(1 << IRQ_ECC_UNCORR));

    // Writes that do not clear, then a clear
    reg_write(REG_ECC_LOG, 32'hFFFF_FFFE);
    reg_write(REG_ECC_LOG, 32'hFFFF_FFFF, 4'hE);
    reg_check(REG_ECC_LOG, 32'(log_value(evt, 1'b0, 1, 5)));
    reg_write(REG_ECC_LOG, 32'h1, 4'h1);
    reg_check(REG_ECC_LOG, 32'h0);

    // Interrupt bits: clear, and an event in the cycle of the clear
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_ECC_UNCORR));
    idle(1);
    if (irq !== 1'b1) fail("o_irq low with ECC_UNCORR set and enabled");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_ECC_CORR));
    for (int kind = 1; kind <= 2; kind++) begin
      access_evt = '{default: '0};
      access_evt.ecc[7][0] = random_error(kind);
      access_evt_armed = 1'b1;
      reg_write(REG_IRQ_STATUS, IRQ_ALL);
      reg_check(REG_IRQ_STATUS, kind == 1 ? 32'(1 << IRQ_ECC_CORR) : 32'(1 << IRQ_ECC_UNCORR));
    end
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reg_write(REG_IRQ_STATUS, IRQ_ALL);

    // Error in the cycle of the clearing write is recorded
    repeat (4) begin
      next_evt.ecc[rnd_range(0, STEPS-1)][rnd_range(0, 1)] = random_error(rnd_range(1, 3));
      idle(2);
      evt = random_error(rnd_range(1, 3));
      access_evt = '{default: '0};
      access_evt.ecc[9][0] = evt;
      access_evt_armed = 1'b1;
      reg_write(REG_ECC_LOG, 32'h1);
      reg_check(REG_ECC_LOG, 32'(log_value(evt, 1'b0, 0, 9)));
    end

    // Order within a cycle: step, then engine
    reg_write(REG_ECC_LOG, 32'h1);
    next_evt.ecc[3][1] = random_error(2);
    next_evt.ecc[7][0] = random_error(1);
    evt = random_error(1);
    next_evt.ecc[3][0] = evt;
    idle(2);
    reg_check(REG_ECC_LOG, 32'(log_value(evt, 1'b0, 0, 3)));
    reg_write(REG_ECC_LOG, 32'h1);
    evt = random_error(3);
    next_evt.ecc[6][1] = evt;
    next_evt.ecc[10][0] = random_error(2);
    idle(2);
    reg_check(REG_ECC_LOG, 32'(log_value(evt, 1'b0, 1, 6)));

    // CMD reads: corrected, uncorrectable with PSLVERR and no TBL_ERR
    for (int kind = 1; kind <= 3; kind++) begin
      reg_write(REG_ECC_LOG, 32'h1);
      reg_write(REG_IRQ_STATUS, IRQ_ALL);
      fill_data();
      cmd_ecc_kind = kind;
      command_status(T_UCODE, model.shadow(), 1'b0, 4 + kind, 2 * kind, slverr);
      if (slverr !== (kind != 1))
        fail($sformatf("CMD read with error kind %0d: PSLVERR %0b", kind, slverr));
      reg_check(REG_IRQ_STATUS, kind == 1 ? 32'(1 << IRQ_ECC_CORR) : 32'(1 << IRQ_ECC_UNCORR));
      reg_read(REG_ECC_LOG, rdata);
      if (rdata[2:0] !== {1'b1, kind != 1, 1'b1} || rdata[11:8] !== 4'(4 + kind)
          || rdata[15:12] !== 4'(2 * kind) || rdata[4] !== 1'(model.shadow()))
        fail($sformatf("ECC_LOG %08h after a CMD read", rdata));
      read_data_regs();
    end

    // Table and traffic error in one cycle: the traffic read is logged
    reg_write(REG_ECC_LOG, 32'h1);
    cmd_ecc_kind = 2;
    traffic_with_table = 1'b1;
    command_status(T_UCODE, model.shadow(), 1'b0, 0, 1, slverr);
    if (!slverr) fail("CMD read of an uncorrectable word without PSLVERR");
    reg_read(REG_ECC_LOG, rdata);
    if (rdata[2] !== 1'b0 || rdata[11:8] !== 4'(STEPS - 1))
      fail($sformatf("ECC_LOG %08h: table read logged before a traffic read", rdata));
    if (traffic_with_table) fail("traffic error with the table answer not injected");

    // Random CMD reads and writes with errors
    table_ecc_on = 1'b1;
    repeat (40) begin
      if (rnd() % 3 == 0) reg_write(REG_ECC_LOG, 32'h1);
      fill_data();
      command(int'(rnd() % 2), model.shadow(), 1'b0, int'(rnd() % STEPS),
              int'(rnd() % UCODE_WORDS));
      reg_read(REG_ECC_LOG, rdata);
    end
    table_ecc_on = 1'b0;
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_write(REG_ECC_LOG, 32'h1);
  endtask

  // Corrected errors on the reads of a check
  task automatic test_check_errors();
    bit   [31:0] crc;
    logic [31:0] rdata;
    drain();
    wait_commit_done();
    write_image(model.shadow(), IMG_BLANK);
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_write(REG_ECC_LOG, 32'h1);
    table_ecc_on = 1'b1;
    check_bank(crc);
    table_ecc_on = 1'b0;
    reg_read(REG_IRQ_STATUS, rdata);
    if (!rdata[IRQ_ECC_CORR]) fail("no ECC_CORR from the reads of a check");
    reg_read(REG_ECC_LOG, rdata);
    if (rdata[2:0] !== 3'b101) fail($sformatf("ECC_LOG %08h after a check", rdata));
    read_all();
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_write(REG_ECC_LOG, 32'h1);
  endtask

  // ===========================================================================
  // Consistency rules
  // ===========================================================================
  // Bit positions of the microcode word and transition entry layouts
  localparam int W_TYPE = 1;
  localparam int W_SEL_SRC = 17;
  localparam int W_SIZE_SRC = 20;
  localparam int W_EXT = 23;
  localparam int EXT_SIZE = 16;
  localparam int W_PIPE = 151;
  localparam int PIPE_SIZE = 36;
  localparam int PIPE_OP = 20;
  localparam int W_KW = 259;
  localparam int KW_SIZE = 18;
  localparam int E_ACTION = 1;
  localparam int E_NEXT = 3;
  localparam int E_TYPE_VALUE = 39;
  localparam int E_TYPE_MASK = 79;

  localparam int TC_CONTINUE = 0;
  localparam int TC_DONE = 1;
  localparam int TC_ILLEGAL = 3;

  localparam int RULE_COUNT = 8;

  int rule_cases  [RULE_COUNT+1];
  int rule_checks;

  function automatic bit [UCODE_BITS-1:0] valid_word(int hdr_type);
    bit [UCODE_BITS-1:0] word = '0;
    word[0] = 1'b1;
    word[W_TYPE+:8] = 8'(hdr_type);
    return word;
  endfunction

  function automatic bit [UCODE_BITS-1:0] with_field(bit [UCODE_BITS-1:0] word, int field,
                                                     int bit_off, int width_m1);
    word[W_EXT+EXT_SIZE*field+:EXT_SIZE] = {5'(width_m1), 9'(bit_off), 1'b0, 1'b1};
    return word;
  endfunction

  function automatic bit [UCODE_BITS-1:0] with_write(bit [UCODE_BITS-1:0] word, int write, bit copy,
                                                     int src, int key_off, int count_m1);
    word[W_KW+KW_SIZE*write+:KW_SIZE] = {4'(count_m1), 6'(key_off), 6'(src), copy, 1'b1};
    return word;
  endfunction

  // Operation op_i, i from 1 to 4, of pipeline pipe
  function automatic bit [UCODE_BITS-1:0] with_op(bit [UCODE_BITS-1:0] word, int pipe, int op,
                                                  int code);
    word[W_PIPE+PIPE_SIZE*pipe+PIPE_OP+4*(op-1)+:4] = 4'(code);
    return word;
  endfunction

  function automatic bit [UCODE_BITS-1:0] tc_entry(bit valid, int action, int next_index,
                                                   int hdr_type, int type_mask);
    bit [UCODE_BITS-1:0] entry = '0;
    entry[0]               = valid;
    entry[E_ACTION+:2]     = 2'(action);
    entry[E_NEXT+:4]       = 4'(next_index);
    entry[E_TYPE_VALUE+:8] = 8'(hdr_type);
    entry[E_TYPE_MASK+:8]  = 8'(type_mask);
    return entry;
  endfunction

  task automatic write_bits(int table_id, int step, int index, bit [UCODE_BITS-1:0] bits);
    logic slverr;
    for (int word = 0; word < DATA_WORDS; word++) begin
      reg_write(REG_DATA0 + 12'(4 * word), bits[word*32+:32]);
    end
    command_status(table_id, 1, 1'b1, step, index, slverr);
    if (slverr)
      fail($sformatf("write of table %0d step %0d index %0d rejected", table_id, step, index));
  endtask

  // Check of bank 1 against the first failure worked out by hand from the
  // rules, rule 0 for a pass
  task automatic rule_check(string name, int rule, int step, int index);
    bit   [31:0] crc;
    bit   [31:0] expected;
    logic [31:0] rdata;
    model.image_verdict[1] = '{known: 1'b1, rule: rule, step: step, index: index};
    check_bank(crc);
    expected = 32'hA | (rule == 0 ? 32'h4 : 32'h0) | 32'(rule << 4) | 32'(step << 8)
             | 32'(index << 12);
    reg_read(REG_CHECK_STATUS, rdata);
    if (rdata !== expected) begin
      fail($sformatf("%s: CHECK_STATUS %08h, expected %08h", name, rdata, expected));
    end
    reg_check(REG_CHECK_CRC, crc);
    rule_cases[rule]++;
    rule_checks++;
  endtask

  // Port 0 reaches word 5 of step 0 (type 0). The changes build on each
  // other, and each check covers the whole bank.
  task automatic test_check_rules();
    bit   [UCODE_BITS-1:0] word;
    logic [          31:0] rdata;
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    write_image(1, IMG_WORD);
    rule_check("port 0 to a valid word", 0, 0, 0);

    // Reachability through CONTINUE entries
    write_bits(T_TCAM, 0, 0, tc_entry(1'b1, TC_CONTINUE, 9, 8'h00, 8'hFF));
    rule_check("CONTINUE to an invalid word", 1, 1, 9);
    write_bits(T_UCODE, 1, 9, valid_word(8'h22));
    rule_check("CONTINUE to a valid word", 0, 0, 0);
    write_bits(T_TCAM, 1, 4, tc_entry(1'b1, TC_CONTINUE, 3, 8'h23, 8'hFF));
    rule_check("type not matched", 0, 0, 0);
    write_bits(T_TCAM, 1, 4, tc_entry(1'b1, TC_CONTINUE, 3, 8'h23, 8'hFE));
    rule_check("type matched under the mask", 1, 2, 3);
    write_bits(T_TCAM, 1, 4, tc_entry(1'b1, TC_DONE, 3, 8'h22, 8'hFF));
    rule_check("DONE adds nothing", 0, 0, 0);
    write_bits(T_TCAM, 1, 4, tc_entry(1'b0, TC_CONTINUE, 3, 8'h22, 8'hFF));
    rule_check("invalid CONTINUE adds nothing", 0, 0, 0);

    // Rules 2 to 6 on word 2 of step 3, which nothing reaches
    write_bits(T_UCODE, 3, 2, with_field(valid_word(8'h40), 7, 511, 0));
    rule_check("field ending at bit 511", 0, 0, 0);
    write_bits(T_UCODE, 3, 2, with_field(valid_word(8'h40), 7, 511, 1));
    rule_check("field ending at bit 512", 2, 3, 2);
    write_bits(T_UCODE, 3, 2, with_write(valid_word(8'h40), 1, 1'b1, 48, 0, 15));
    rule_check("copy ending at region byte 63", 0, 0, 0);
    write_bits(T_UCODE, 3, 2, with_write(valid_word(8'h40), 1, 1'b1, 49, 0, 15));
    rule_check("copy ending at region byte 64", 3, 3, 2);
    write_bits(T_UCODE, 3, 2, with_write(valid_word(8'h40), 2, 1'b1, 0, 48, 15));
    rule_check("copy ending at key byte 63", 0, 0, 0);
    write_bits(T_UCODE, 3, 2, with_write(valid_word(8'h40), 2, 1'b1, 0, 49, 15));
    rule_check("copy ending at key byte 64", 4, 3, 2);

    // A value write takes count_m1[1:0] + 1 bytes
    write_bits(T_UCODE, 3, 2, with_write(valid_word(8'h40), 3, 1'b0, 14, 60, 7));
    rule_check("value ending at key byte 63", 0, 0, 0);
    write_bits(T_UCODE, 3, 2, with_write(valid_word(8'h40), 3, 1'b0, 14, 61, 7));
    rule_check("value ending at key byte 64", 4, 3, 2);
    write_bits(T_UCODE, 3, 2, with_op(valid_word(8'h40), 2, 4, 11));
    rule_check("opcode 11", 0, 0, 0);
    write_bits(T_UCODE, 3, 2, with_op(valid_word(8'h40), 2, 4, 12));
    rule_check("opcode 12", 0, 0, 0);
    write_bits(T_UCODE, 3, 2, with_op(valid_word(8'h40), 2, 4, 13));
    rule_check("opcode 13", 5, 3, 2);
    word = valid_word(8'h40);
    word[W_SEL_SRC+:3] = 3'd4;
    word[W_SIZE_SRC+:3] = 3'd4;
    write_bits(T_UCODE, 3, 2, word);
    rule_check("select and size source 4", 0, 0, 0);
    word[W_SIZE_SRC+:3] = 3'd5;
    write_bits(T_UCODE, 3, 2, word);
    rule_check("size source 5", 6, 3, 2);
    write_bits(T_UCODE, 3, 2, with_write(valid_word(8'h40), 0, 1'b0, 15, 0, 0));
    rule_check("value source 15", 6, 3, 2);

    // The lowest rule of a word, then the first entry in image order
    word = with_write(valid_word(8'h40), 0, 1'b1, 60, 0, 4);
    word = with_op(word, 0, 1, 15);
    word[W_SEL_SRC+:3] = 3'd7;
    write_bits(T_UCODE, 3, 2, word);
    rule_check("COPY, OPCODE and SOURCE in one word", 3, 3, 2);
    write_bits(T_TCAM, 2, 7, tc_entry(1'b0, TC_ILLEGAL, 0, 8'h00, 8'h00));
    rule_check("invalid entry with action 3", 3, 3, 2);
    write_bits(T_TCAM, 2, 7, tc_entry(1'b1, TC_ILLEGAL, 0, 8'h00, 8'h00));
    rule_check("action 3 ahead of a later word", 7, 2, 7);
    write_bits(T_TCAM, 2, 7, '0);
    write_bits(T_UCODE, 3, 2, '0);
    rule_check("failures removed", 0, 0, 0);

    // An uncorrectable read of the check fails ECC alone
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_write(REG_ECC_LOG, 32'h1);
    check_uncorr_key = table_key(T_UCODE, 1, 4, 3);
    rule_check("uncorrectable invalid word", 8, 4, 3);
    reg_read(REG_ECC_LOG, rdata);
    if (rdata[2:0] !== 3'b111 || rdata[11:8] !== 4'd4 || rdata[15:12] !== 4'd3) begin
      fail($sformatf("ECC_LOG %08h after an uncorrectable check read", rdata));
    end
    reg_read(REG_IRQ_STATUS, rdata);
    if (!rdata[IRQ_ECC_UNCORR]) fail("no ECC_UNCORR from an uncorrectable check read");
    reg_write(REG_ECC_LOG, 32'h1);
    check_uncorr_key = table_key(T_UCODE, 1, 0, 5);
    rule_check("uncorrectable reached word", 8, 0, 5);

    // A failed check refuses COMMIT
    reg_write(REG_COMMIT_CRC, model.check_crc);
    arm(ACT_COMMIT);
    local_strobe();
    status_check(ACT_COMMIT, R_CHECK_FAILED);
    reg_check(REG_EPOCH, 32'h0);
    check_uncorr_key = -1;
    rule_check("clean read", 0, 0, 0);
    read_all();
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_write(REG_ECC_LOG, 32'h1);
  endtask

  task automatic run_check_rules();
    test_check_rules();
    idle(10);
    for (int rule = 0; rule <= RULE_COUNT; rule++) begin
      if (rule_cases[rule] == 0) fail($sformatf("no case with rule %0d", rule));
    end
    if (checks_done != rule_checks) begin
      fail($sformatf("%0d checks completed, expected %0d", checks_done, rule_checks));
    end
    $display("checks %0d, cases by rule 0 to 8: %0d %0d %0d %0d %0d %0d %0d %0d %0d", checks_done,
             rule_cases[0], rule_cases[1], rule_cases[2], rule_cases[3], rule_cases[4],
             rule_cases[5], rule_cases[6], rule_cases[7], rule_cases[8]);
    verdict(errors, "tb_nwl_cfg");
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    int seed;
    seed = plusarg_seed();
    rng_state = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);

    mapped_list = {
      REG_ID,
      REG_VERSION,
      REG_CTRL,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_EPOCH,
      REG_INFLIGHT,
      REG_COMMIT_STATUS,
      REG_COMMIT_SEQ,
      REG_BANK_STATUS,
      REG_COMMIT_CRC,
      REG_COMMIT_CTRL,
      REG_CHECK_CTRL,
      REG_CHECK_STATUS,
      REG_CHECK_CRC,
      REG_CMD
    };
    for (int word = 0; word < DATA_WORDS; word++) mapped_list.push_back(REG_DATA0 + 12'(4 * word));
    for (int index = 0; index < COUNTER_COUNT; index++) mapped_list.push_back(counter_reg(index));
    mapped_list.push_back(REG_ECC_LOG);
    foreach (REG_READ_ONLY[index]) ro_list.push_back(REG_READ_ONLY[index]);
    for (int index = 0; index < COUNTER_COUNT; index++) ro_list.push_back(counter_reg(index));

    model              = new();
    errors             = 0;
    cyc                = 0;
    traffic_on         = 1'b0;
    traffic_banks      = 2'b11;
    events_on          = 1'b0;
    next_evt           = '{default: '0};
    access_evt         = '{default: '0};
    access_evt_armed   = 1'b0;
    commit_in_access   = 1'b0;
    commit_in_setup    = 1'b0;
    commit_cycle       = -1;
    model_busy         = 1'b0;
    request_expected   = 1'b0;
    request_seen       = 1'b0;
    set_and_clear      = 0;
    first_cycle_access = 0;
    reset_completions  = 0;
    checks_done        = 0;
    check_refusals     = 0;
    reset_last         = 1'b1;
    reset_setup        = 1'b0;
    reset_answers      = 0;
    last_cycle_answers = 0;
    wait_limit_reads   = 0;
    setup_check_ok     = 1'b1;
    setup_counter      = -1;
    table_ecc_on       = 1'b0;
    traffic_with_table = 1'b0;
    cmd_ecc_kind       = -1;
    check_uncorr_key   = -1;
    rule_cases         = '{default: 0};
    rule_checks        = 0;
    busy_uncorr        = 1'b0;
    wraps_seen         = 0;
    log_clear_hits     = 0;
    log_priority_hits  = 0;
    two_result_cycles  = 0;
    uncorr_cmd_reads   = 0;
    pending_evt        = '{default: '0};
    image_base         = '{0, 0};
    reject_count       = '{default: 0};
    accept_count       = '{default: 0};
    reason_count       = '{default: 0};
    rst_n              = 1'b0;
    apb_release();
    rx_evt       = '0;
    res_drop     = '0;
    commit       = 1'b0;
    inflight_inc = '0;
    inflight_dec = '0;
    exit_valid   = '0;
    exit_bank    = '0;
    tbl_rdata    = '0;
    next_seq     = '0;
    res_valid    = '0;
    res_ready    = 1'b0;
    res_kind     = '0;
    ecc_evt      = '0;
    tbl_ecc      = '0;

    @(negedge clk);
    idle(5);
    rst_n = 1'b1;

    // Consistency rules alone, which ends the run
    if ($test$plusargs("check_rules")) run_check_rules();

    test_reset_values();
    test_ro_writes();
    test_unmapped();
    test_tables();
    test_pstrb();
    test_rejects();
    test_interrupts();
    test_counters();
    test_reset();
    test_reset_transfers();
    test_reset_transfer_chains();
    test_cmd_after_reset();
    test_refusals();
    test_commit_revert();
    test_ordering();
    test_reset_cases();
    test_event_counters();
    test_ecc_log();
    test_check_errors();
    idle(10);

    // Every check was reached
    if (reject_count[CMD_ACTIVE] == 0) fail("no CMD rejected for the active bank");
    if (reject_count[CMD_IN_USE] == 0) fail("no CMD rejected for a bank in use");
    if (reject_count[CMD_CHECKING] == 0) fail("no CMD rejected during a check");
    if (reject_count[CMD_ILLEGAL] == 0) fail("no CMD rejected as illegal");
    for (int table_id = 0; table_id < 3; table_id++) begin
      if (accept_count[table_id][0] == 0 || accept_count[table_id][1] == 0) begin
        fail($sformatf("table %0d not both read and written", table_id));
      end
    end
    for (int reason = 0; reason < 8; reason++) begin
      if (reason_count[reason] == 0) fail($sformatf("strobe reason %0d never reached", reason));
    end
    foreach (corner_count[name]) $display("corner %0s: %0d", name, corner_count[name]);
    if (corner_count.size() < 8) fail("strobe corners not all reached");
    if (set_and_clear < 5) fail("IRQ set and clear in one cycle not reached for every event");
    if (first_cycle_access == 0) fail("no APB access in the first cycle after reset");
    if (reset_completions == 0) fail("no CMD write completed in the first reset cycle");
    if (reset_answers == 0) fail("no transfer set up in reset answered in reset");
    if (last_cycle_answers == 0) fail("no transfer set up in the last reset cycle");
    if (reject_count[CMD_IN_RESET] == 0) fail("no CMD write set up in the last reset cycle");
    if (wait_limit_reads != 6) fail($sformatf("%0d of 6 CMD reads after reset", wait_limit_reads));
    if (checks_done < 8) fail($sformatf("only %0d checks completed", checks_done));
    if (check_refusals == 0) fail("no check start refused");
    if (wraps_seen < COUNTER_COUNT) fail($sformatf("only %0d counters wrapped", wraps_seen));
    if (log_clear_hits == 0) fail("no error in the cycle of an ECC_LOG clear");
    if (log_priority_hits == 0) fail("no two read errors in one cycle");
    if (two_result_cycles == 0) fail("no two results in one cycle");
    if (uncorr_cmd_reads == 0) fail("no CMD read of an uncorrectable word");
    $display("errors in one cycle %0d, log clears with an error %0d, uncorrectable CMD reads %0d",
             log_priority_hits, log_clear_hits, uncorr_cmd_reads);

    $display("set up in reset: %0d answered in reset, %0d after it; CMD reads after reset %0d",
             reset_answers, last_cycle_answers, wait_limit_reads);
    $display("cycles %0d, checks %0d, CMD accepted %0d, rejected %0d/%0d/%0d/%0d", cyc,
             checks_done, reject_count[CMD_ACCEPT], reject_count[CMD_ACTIVE],
             reject_count[CMD_IN_USE], reject_count[CMD_CHECKING], reject_count[CMD_ILLEGAL]);
    $display("strobes by reason 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d", reason_count[0],
             reason_count[1], reason_count[2], reason_count[3], reason_count[4], reason_count[5],
             reason_count[6], reason_count[7]);
    verdict(errors, "tb_nwl_cfg");
  end

endmodule
