// =============================================================================
// tb_nwl_cfg.sv : Unit testbench for the configuration block
// =============================================================================

module tb_nwl_cfg;
  import nwl_pkg::*;

  // ===========================================================================
  // Register map and fields
  // ===========================================================================
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_EPOCH = 12'h018;
  localparam logic [11:0] A_INFLIGHT = 12'h01C;
  localparam logic [11:0] A_COMMIT_STATUS = 12'h020;
  localparam logic [11:0] A_COMMIT_SEQ = 12'h024;
  localparam logic [11:0] A_DATA0 = 12'h040;
  localparam logic [11:0] A_CMD = 12'h070;
  localparam logic [11:0] A_CNT0 = 12'h080;

  localparam int DATA_WORDS = 12;
  localparam int COUNTER_COUNT = 6;
  localparam int CNT_STARTS = 0;
  localparam int CNT_WIN_DROP = 1;
  localparam int CNT_START_DROP = 2;
  localparam int CNT_RES_DROP = 3;
  localparam int CNT_RX_BREAK = 4;
  localparam int CNT_ORPHAN = 5;

  localparam int IRQ_TBL_ERR = 0;
  localparam int IRQ_ADDR_ERR = 1;
  localparam int IRQ_WIN_DROP = 2;
  localparam int IRQ_RES_DROP = 3;
  localparam int IRQ_RX_BREAK = 4;
  localparam int IRQ_ORPHAN = 5;
  localparam int IRQ_COMMIT_REFUSED = 6;
  localparam int IRQ_BITS = 7;

  localparam bit [31:0] ID_VALUE = 32'h4E57_4C50;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;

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

  localparam int MAX_WAIT = 4;
  localparam int CMD_LOCK = 8;
  localparam int ACCESS_LIMIT = 20;
  localparam int MAX_LIFETIME = 150;
  localparam int ERROR_PRINTS = 30;

  // Reject reasons
  localparam int CMD_ACCEPT = 0;
  localparam int CMD_PARSE_EN = 1;
  localparam int CMD_INFLIGHT = 2;
  localparam int CMD_ILLEGAL = 3;
  localparam int CMD_IN_RESET = 4;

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

  // ===========================================================================
  // Reference register model
  // ===========================================================================
  class cfg_model;
    bit                  parse_en;
    bit [ STAMP_LAG-1:0] parse_recent;
    bit [  IRQ_BITS-1:0] irq_status;
    bit [  IRQ_BITS-1:0] irq_enable;
    bit [          12:0] cmd;
    bit [          31:0] data        [   DATA_WORDS];
    bit [          31:0] counter     [COUNTER_COUNT];
    bit                  commit_seen;
    int                  inflight    [            2];
    bit [UCODE_BITS-1:0] ucode[int];
    bit [ TCAM_BITS-1:0] tcam[int];
    bit [PORT_ENTRY-1:0] port[int];

    function new();
      reset();
    endfunction

    // Tables keep their contents
    function void reset();
      parse_en     = 1'b0;
      parse_recent = '0;
      irq_status   = '0;
      irq_enable  = '0;
      cmd         = '0;
      commit_seen = 1'b0;
      foreach (data[word]) data[word] = '0;
      foreach (counter[index]) counter[index] = '0;
      inflight[0] = 0;
      inflight[1] = 0;
    endfunction

    static function int key(int table_id, int bank, int step, int index);
      return ((table_id * 2 + bank) * 16 + step) * 32 + index;
    endfunction

    static function bit [31:0] merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] strb);
      bit [31:0] result;
      for (int lane = 0; lane < 4; lane++) begin
        result[lane*8+:8] = strb[lane] ? wdata[lane*8+:8] : old[lane*8+:8];
      end
      return result;
    endfunction

    static function bit is_data(bit [11:0] addr);
      return addr[11:2] >= A_DATA0[11:2] && addr[11:2] < A_DATA0[11:2] + DATA_WORDS;
    endfunction

    static function bit is_counter(bit [11:0] addr);
      return addr[11:2] >= A_CNT0[11:2] && addr[11:2] < A_CNT0[11:2] + COUNTER_COUNT;
    endfunction

    static function bit mapped(bit [11:0] addr);
      bit [11:0] word;
      word = {addr[11:2], 2'b00};
      if (is_data(addr) || is_counter(addr)) return 1'b1;
      case (word)
        A_ID, A_VERSION, A_CTRL, A_STATUS, A_IRQ_STATUS, A_IRQ_ENABLE, A_EPOCH, A_INFLIGHT,
        A_COMMIT_STATUS, A_COMMIT_SEQ, A_CMD:
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    function bit [31:0] read(bit [11:0] addr);
      bit [11:0] word;
      word = {addr[11:2], 2'b00};
      if (!mapped(addr)) return '0;
      if (is_data(addr)) return data[addr[11:2]-A_DATA0[11:2]];
      if (is_counter(addr)) return counter[addr[11:2]-A_CNT0[11:2]];
      case (word)
        A_ID:            return ID_VALUE;
        A_VERSION:       return VERSION_VALUE;
        A_CTRL:          return {31'd0, parse_en};
        // BUSY never reads as set, since APB is held during a table access
        A_STATUS:        return {29'd0, 1'b0, 1'b1, parse_en};
        A_IRQ_STATUS:    return 32'(irq_status);
        A_IRQ_ENABLE:    return 32'(irq_enable);
        A_EPOCH:         return '0;
        A_INFLIGHT:      return {7'd0, 9'(inflight[1]), 7'd0, 9'(inflight[0])};
        A_COMMIT_STATUS: return commit_seen ? 32'h0000_0011 : 32'h0;
        A_COMMIT_SEQ:    return '0;
        A_CMD:           return 32'(cmd);
        default:         return '0;
      endcase
    endfunction

    // Register write other than CMD, returns the IRQ_STATUS clear mask
    function bit [IRQ_BITS-1:0] write(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
      bit [11:0] word;
      bit [31:0] merged;
      word = {addr[11:2], 2'b00};
      if (is_data(addr)) begin
        data[addr[11:2]-A_DATA0[11:2]] = merge(data[addr[11:2]-A_DATA0[11:2]], wdata, strb);
        return '0;
      end
      case (word)
        A_CTRL: begin
          merged   = merge({31'd0, parse_en}, wdata, strb);
          parse_en = merged[0];
        end
        A_IRQ_ENABLE: begin
          merged     = merge(32'(irq_enable), wdata, strb);
          irq_enable = merged[IRQ_BITS-1:0];
        end
        A_IRQ_STATUS: begin
          merged = merge(32'h0, wdata, strb);
          return merged[IRQ_BITS-1:0];
        end
        default: ;
      endcase
      return '0;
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

    function int cmd_check(bit [12:0] value);
      if (parse_en || parse_recent != '0) return CMD_PARSE_EN;
      if (inflight[0] != 0 || inflight[1] != 0) return CMD_INFLIGHT;
      if (!cmd_legal(value)) return CMD_ILLEGAL;
      return CMD_ACCEPT;
    endfunction

    function bit [DATA_WORDS*32-1:0] data_bits();
      bit [DATA_WORDS*32-1:0] bits;
      foreach (data[word]) bits[word*32+:32] = data[word];
      return bits;
    endfunction

    function bit [UCODE_BITS-1:0] stage_entry(int table_id, int entry_key);
      if (table_id == T_UCODE) begin
        return ucode.exists(entry_key) ? ucode[entry_key] : seed_entry(entry_key);
      end
      return tcam.exists(
          entry_key
      ) ? UCODE_BITS'(tcam[entry_key]) : UCODE_BITS'(seed_entry(
          entry_key
      ) & {TCAM_BITS{1'b1}});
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
      entry_key = key(table_id, bank, table_id == T_PORT ? 0 : step, index);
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
  endclass

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                                clk;
  logic                                                rst_n;
  logic                                                psel;
  logic                                                penable;
  logic                                                pwrite;
  logic            [             11:0]                 paddr;
  logic            [             31:0]                 pwdata;
  logic            [              3:0]                 pstrb;
  logic            [              2:0]                 pprot;
  logic                                                pready;
  logic            [             31:0]                 prdata;
  logic                                                pslverr;
  logic                                                irq;
  logic                                                commit;
  logic                                                commit_done;
  logic            [   EPOCH_BITS-1:0]                 epoch;
  logic                                                prog_ok;
  nwl_port_entry_t [   BANK_COUNT-1:0][PORT_COUNT-1:0] port_table;
  nwl_tbl_req_t                                        tbl_req;
  logic            [TBL_DATA_BITS-1:0]                 tbl_rdata;
  logic            [   BANK_COUNT-1:0][           2:0] inflight_inc;
  logic            [   BANK_COUNT-1:0][           2:0] inflight_dec;
  logic            [ ENGINE_COUNT-1:0]                 exit_valid;
  logic            [ ENGINE_COUNT-1:0]                 exit_bank;
  nwl_rx_evt_t                                         rx_evt;
  logic            [              1:0]                 res_drop;
  logic            [     SEQ_BITS-1:0]                 next_seq;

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
      .i_next_seq    (next_seq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Testbench state
  // ===========================================================================
  typedef struct {
    nwl_rx_evt_t rx;
    logic [1:0]  res_drop;
    logic        commit;
  } tb_evt_t;

  typedef struct {
    int bank;
    int due;
    bit is_exit;
  } packet_t;

  cfg_model                     model;
  int                           errors;
  int                           cyc;

  // Stimulus controls
  bit                           traffic_on;
  bit       [              1:0] traffic_banks;
  bit                           events_on;
  tb_evt_t                      next_evt;
  tb_evt_t                      access_evt;
  bit                           access_evt_armed;
  bit                           commit_in_access;
  packet_t                      pending            [$];

  // APB transfer in progress, as seen by the monitor
  bit                           model_busy;
  bit       [             12:0] busy_cmd;
  int                           busy_waits;
  bit                           request_expected;
  bit                           request_seen;

  // Response expected for the transfer in its setup phase
  bit       [             31:0] setup_read;
  int                           setup_verdict;
  bit                           after_reset;
  bit                           reset_last;
  bit                           setup_last;

  // Last sampled APB result
  logic                         s_pready;
  logic     [             31:0] s_prdata;
  logic                         s_pslverr;

  // Fake stage tables and read response
  bit       [   UCODE_BITS-1:0] stage_ucode        [int];
  bit       [    TCAM_BITS-1:0] stage_tcam         [int];
  int                           response_cycle;
  bit       [TBL_DATA_BITS-1:0] response_data;

  // Register lists
  logic     [             11:0] mapped_list        [$];
  logic     [             11:0] ro_list            [$];

  // Coverage of the checks
  int                           reject_count       [5];
  int                           accept_count       [3]   [2];
  int                           set_and_clear;
  int                           first_cycle_access;
  int                           reset_completions;
  int                           lock_checks;

  // ===========================================================================
  // Error reporting
  // ===========================================================================
  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $display("ERROR cycle %0d: %s", cyc, message);
    end
  endfunction

  // ===========================================================================
  // Background stimulus and fake stage, driven at the falling edge
  // ===========================================================================
  task automatic drive_background();
    tb_evt_t evt;
    int      dec_count[2];
    int      engine;
    int      count;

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
    end
    if (access_evt_armed && psel && penable) begin
      evt.rx           = evt.rx | access_evt.rx;
      evt.res_drop     = evt.res_drop | access_evt.res_drop;
      evt.commit       = evt.commit | access_evt.commit;
      access_evt_armed = 1'b0;
    end
    if (commit_in_access && psel && penable) begin
      evt.commit = 1'b1;
    end
    rx_evt = evt.rx;
    res_drop = evt.res_drop;
    commit = evt.commit;
    next_evt = '{default: '0};

    // Stamped packets
    inflight_inc = '0;
    if (traffic_on) begin
      for (int bank = 0; bank < 2; bank++) begin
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
    if (cyc == response_cycle) begin
      tbl_rdata = response_data;
    end
    next_seq = rnd();
  endtask

  // ===========================================================================
  // Monitor, checker and model update, just before the rising edge
  // ===========================================================================
  function automatic void check_outputs();
    if (commit_done !== !after_reset) begin
      fail($sformatf("o_commit_done %0b, %0s", commit_done,
                     after_reset ? "first cycle after reset" : "outside reset"));
    end
    if (epoch !== '0) fail($sformatf("o_epoch %0h, expected 0", epoch));
    if (prog_ok !== model.parse_en)
      fail($sformatf("o_prog_ok %0b, expected %0b", prog_ok, model.parse_en));
    if (irq !== |(model.irq_status & model.irq_enable)) begin
      fail($sformatf("o_irq %0b, status %0h enable %0h", irq, model.irq_status, model.irq_enable));
    end
    if (!model_busy) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int index = 0; index < PORTS; index++) begin
          int entry_key = cfg_model::key(T_PORT, bank, 0, index);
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

  function automatic void check_request();
    int table_id;
    int entry_key;
    if (tbl_req.valid !== 1'b1) return;
    if (!request_expected) begin
      fail("table request without an accepted CMD");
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
    entry_key =
        cfg_model::key(table_id, int'(busy_cmd[2]), int'(busy_cmd[7:4]), int'(busy_cmd[12:8]));
    if (busy_cmd[3]) begin
      if (tbl_req.wdata !== model.data_bits()) fail("table request write data differs from DATA");
      if (table_id == T_UCODE) stage_ucode[entry_key] = tbl_req.wdata[UCODE_BITS-1:0];
      else stage_tcam[entry_key] = tbl_req.wdata[TCAM_BITS-1:0];
    end else begin
      response_cycle = cyc + TBL_RD_LATENCY;
      if (table_id == T_UCODE) begin
        response_data = stage_ucode.exists(entry_key) ? stage_ucode[entry_key] :
            seed_entry(entry_key);
      end else begin
        // Bits above the entry are noise, which the block must clear
        for (int word = 0; word < TBL_DATA_BITS / 32; word++) begin
          response_data[word*32+:32] = rnd();
        end
        response_data[TCAM_BITS-1:0] = stage_tcam.exists(entry_key) ? stage_tcam[entry_key] :
            seed_entry(entry_key) & {TCAM_BITS{1'b1}};
      end
    end
  endfunction

  function automatic void complete_command();
    int table_id = int'(busy_cmd[1:0]);
    int entry_key = cfg_model::key(
        table_id,
        int'(busy_cmd[2]),
        table_id == T_PORT ? 0 : int'(busy_cmd[7:4]),
        int'(busy_cmd[12:8])
    );
    if (s_pslverr !== 1'b0) fail("accepted CMD completed with PSLVERR");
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
    model_busy       = 1'b0;
    request_expected = 1'b0;
  endfunction

  function automatic void check_apb(inout bit [IRQ_BITS-1:0] clear, inout bit [IRQ_BITS-1:0] set);
    bit [31:0] expected;
    bit [12:0] value;
    int        verdict;

    // The response is taken from the state of the setup cycle
    if (psel && !penable) begin
      setup_read    = model.read(paddr);
      setup_verdict = model.cmd_check(model.cmd_merge(pwdata, pstrb));
      return;
    end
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
    if ({paddr[11:2], 2'b00} != A_CMD) begin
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
    model_busy       = 1'b1;
    busy_cmd         = value;
    busy_waits       = 1;
    request_expected = (value[1:0] != 2'(T_PORT));
    request_seen     = 1'b0;
  endfunction

  function automatic void monitor();
    bit [IRQ_BITS-1:0] clear;
    bit [IRQ_BITS-1:0] set;
    bit                parse_en_now;

    s_pready  = pready;
    s_prdata  = prdata;
    s_pslverr = pslverr;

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
      end else if (pready !== setup_last || (pslverr && !pready) || irq !== 1'b0
                   || commit_done !== 1'b0) begin
        fail($sformatf(
             "outputs in reset: ready %0b err %0b irq %0b done %0b",
             pready,
             pslverr,
             irq,
             commit_done
             ));
      end
      // A request may still show in the first reset cycle, where each stage
      // drops it in its own reset request register
      if (reset_last && tbl_req.valid !== 1'b0) fail("table request after the first reset cycle");
      reset_last = 1'b1;
      setup_last = psel && !penable;
      model.reset();
      pending.delete();
      model_busy       = 1'b0;
      request_expected = 1'b0;
      after_reset      = 1'b1;

      // A setup phase in reset is answered after it, and a CMD write is refused
      if (psel && !penable) begin
        setup_read    = model.read(paddr);
        setup_verdict = CMD_IN_RESET;
      end
      return;
    end

    reset_last = 1'b0;
    setup_last = 1'b0;
    check_outputs();
    check_request();
    clear        = '0;
    set          = '0;
    parse_en_now = model.parse_en;
    check_apb(clear, set);
    model.parse_recent = {model.parse_recent[STAMP_LAG-2:0], parse_en_now};
    after_reset        = 1'b0;

    // Events of this cycle
    set[IRQ_WIN_DROP] |= rx_evt.fifo_drop != 0;
    set[IRQ_RES_DROP] |= res_drop != 0;
    set[IRQ_RX_BREAK] |= rx_evt.start_drop != 0 || rx_evt.open_start || rx_evt.wait_timeout;
    set[IRQ_ORPHAN] |= rx_evt.orphan != 0;
    set[IRQ_COMMIT_REFUSED] |= commit;
    if (clear & set) set_and_clear++;
    model.irq_status = (model.irq_status & ~clear) | set;
    if (commit) model.commit_seen = 1'b1;

    model.counter[CNT_STARTS] += 32'(rx_evt.starts);
    model.counter[CNT_WIN_DROP] += 32'(rx_evt.fifo_drop);
    model.counter[CNT_START_DROP] += 32'(rx_evt.start_drop);
    model.counter[CNT_RES_DROP] += 32'(res_drop);
    model.counter[CNT_RX_BREAK] += 32'(rx_evt.open_start) + 32'(rx_evt.wait_timeout);
    model.counter[CNT_ORPHAN] += 32'(rx_evt.orphan);

    for (int bank = 0; bank < 2; bank++) begin
      model.inflight[bank] += int'(inflight_inc[bank]) - int'(inflight_dec[bank]);
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        if (exit_valid[engine] && int'(exit_bank[engine]) == bank) model.inflight[bank]--;
      end
    end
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
    penable = 1'b1;
    waits   = 0;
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

  task automatic command(int table_id, int bank, bit write, int step, int index,
                         logic [3:0] strb = 4'hF);
    reg_write(A_CMD, {19'd0, 5'(index), 4'(step), write, 1'(bank), 2'(table_id)}, strb);
  endtask

  task automatic fill_data();
    for (int word = 0; word < DATA_WORDS; word++) begin
      reg_write(A_DATA0 + 12'(4 * word), rnd());
    end
  endtask

  task automatic read_data_regs();
    logic [31:0] rdata;
    for (int word = 0; word < DATA_WORDS; word++) begin
      reg_read(A_DATA0 + 12'(4 * word), rdata);
    end
  endtask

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
  // Tests
  // ===========================================================================
  task automatic test_reset_values();
    // Values from the register map, independent of the model
    reg_check(A_ID, ID_VALUE);
    reg_check(A_VERSION, VERSION_VALUE);
    reg_check(A_CTRL, 32'h0);
    reg_check(A_STATUS, 32'h2);
    reg_check(A_IRQ_STATUS, 32'h0);
    reg_check(A_IRQ_ENABLE, 32'h0);
    reg_check(A_EPOCH, 32'h0);
    reg_check(A_INFLIGHT, 32'h0);
    reg_check(A_COMMIT_STATUS, 32'h0);
    reg_check(A_COMMIT_SEQ, 32'h0);
    reg_check(A_CMD, 32'h0);
    for (int word = 0; word < DATA_WORDS; word++) reg_check(A_DATA0 + 12'(4 * word), 32'h0);
    for (int index = 0; index < COUNTER_COUNT; index++) reg_check(A_CNT0 + 12'(4 * index), 32'h0);

    // Byte offset ignored
    for (int offset = 1; offset < 4; offset++) reg_check(A_ID + 12'(offset), ID_VALUE);
  endtask

  task automatic test_ro_writes();
    foreach (ro_list[index]) begin
      reg_write(ro_list[index], rnd(), 4'(rnd()));
      reg_write(ro_list[index], 32'hFFFF_FFFF);
    end
    read_all();
  endtask

  task automatic test_pstrb();
    logic [11:0] rw_list[$];
    logic [31:0] rdata;
    rw_list = {A_CTRL, A_IRQ_ENABLE};
    for (int word = 0; word < DATA_WORDS; word++) rw_list.push_back(A_DATA0 + 12'(4 * word));
    repeat (300) begin
      logic [11:0] addr = rw_list[rnd()%rw_list.size()];
      reg_write(addr, rnd(), 4'(rnd()));
      reg_read(rw_list[rnd()%rw_list.size()], rdata);
    end
    reg_write(A_CTRL, 32'h0);
    reg_write(A_IRQ_ENABLE, 32'h0);

    // CMD byte lanes, each write is also a command
    repeat (60) begin
      reg_write(A_CMD, rnd(), 4'(rnd()));
      reg_read(A_CMD, rdata);
    end
  endtask

  task automatic test_unmapped();
    logic [11:0] list   [$];
    logic [31:0] rdata;
    logic        slverr;
    list = {
      12'h028,
      12'h02C,
      12'h030,
      12'h03C,
      12'h074,
      12'h078,
      12'h07C,
      12'h098,
      12'h09C,
      12'h0FC,
      12'h100,
      12'h400,
      12'h800,
      12'hFFC,
      12'h02B,
      12'h07F
    };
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
    reg_check(A_IRQ_STATUS, 32'(1 << IRQ_ADDR_ERR));
    read_all();
    reg_write(A_IRQ_STATUS, 32'h7F);
    reg_check(A_IRQ_STATUS, 32'h0);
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

  task automatic test_tables();
    // Port entries are flops with no reset, so load them all first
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
      command(T_UCODE, int'(rnd() % 2), 1'b0, int'(rnd() % STEPS), int'(rnd() % UCODE_WORDS));
      read_data_regs();
      fill_data();
      command(T_TCAM, int'(rnd() % 2), 1'b0, int'(rnd() % STEPS), int'(rnd() % TCAM_ENTRIES));
      read_data_regs();
    end
  endtask

  task automatic test_rejects();
    logic [31:0] rdata;
    // Illegal commands
    command(3, 0, 1'b1, 0, 0);
    command(3, 1, 1'b0, 2, 3);
    for (int step = STEPS; step < 16; step++) begin
      command(T_UCODE, 0, 1'b1, step, 0);
      command(T_TCAM, 1, 1'b0, step, 5);
    end
    for (int index = UCODE_WORDS; index < 32; index += 5) command(T_UCODE, 0, 1'b1, 3, index);
    for (int index = PORTS; index < 32; index += 3) command(T_PORT, 1, 1'b1, 0, index);
    command(T_PORT, 1, 1'b0, 15, 2);
    reg_check(A_IRQ_STATUS, 32'(1 << IRQ_TBL_ERR));
    read_data_regs();
    reg_write(A_IRQ_STATUS, 32'(1 << IRQ_TBL_ERR));

    // While parsing is enabled
    reg_write(A_CTRL, 32'h1);
    for (int table_id = 0; table_id < 3; table_id++) begin
      fill_data();
      command(table_id, 0, 1'b1, 1, 1);
      command(table_id, 1, 1'b0, 1, 1);
    end
    read_data_regs();
    reg_write(A_CTRL, 32'h0);
    reg_write(A_IRQ_STATUS, 32'h7F);

    // Commands at every distance after parsing is disabled
    fill_data();
    for (int gap = 0; gap <= STAMP_LAG + 2; gap++) begin
      reg_write(A_CTRL, 32'h1);
      reg_write(A_CTRL, 32'h0);
      idle(gap);
      command(T_PORT, 1, 1'b1, 0, 3);
    end
    reg_write(A_IRQ_STATUS, 32'h7F);

    // While packets are in flight
    traffic_on = 1'b1;
    idle(20);
    repeat (80) begin
      int table_id = int'(rnd() % 3);
      fill_data();
      command(table_id, int'(rnd() % 2), 1'(rnd()), int'(rnd() % STEPS), int'(rnd() % PORTS));
      if (rnd() % 4 == 0) reg_read(A_INFLIGHT, rdata);
      idle(rnd_range(0, 30));
    end
    drain();

    // Bank 1 alone in flight
    traffic_banks = 2'b10;
    traffic_on    = 1'b1;
    repeat (30) begin
      while (model.inflight[1] == 0) cycle();
      command(int'(rnd() % 3), int'(rnd() % 2), 1'(rnd()), int'(rnd() % STEPS),
              int'(rnd() % PORTS));
    end
    drain();
    traffic_banks = 2'b11;
    reg_check(A_INFLIGHT, 32'h0);
    read_data_regs();
    reg_write(A_IRQ_STATUS, 32'h7F);
  endtask

  task automatic test_interrupts();
    bit [IRQ_BITS-1:0] mask;
    logic [31:0] rdata;
    // Each event with its enable clear, then set
    for (int bit_index = IRQ_WIN_DROP; bit_index < IRQ_BITS; bit_index++) begin
      case (bit_index)
        IRQ_WIN_DROP: next_evt.rx.fifo_drop = 3'd1;
        IRQ_RES_DROP: next_evt.res_drop = 2'd2;
        IRQ_RX_BREAK: next_evt.rx.wait_timeout = 1'b1;
        IRQ_ORPHAN:   next_evt.rx.orphan = 4'd8;
        default:      next_evt.commit = 1'b1;
      endcase
      idle(3);
      reg_check(A_IRQ_STATUS, 32'(1 << bit_index));
      reg_write(A_IRQ_ENABLE, 32'(1 << bit_index));
      idle(2);
      if (irq !== 1'b1) fail($sformatf("o_irq low with bit %0d set and enabled", bit_index));
      reg_write(A_IRQ_ENABLE, 32'(~(1 << bit_index)));
      reg_write(A_IRQ_STATUS, 32'(1 << bit_index));
      reg_check(A_IRQ_STATUS, 32'h0);
    end
    next_evt.rx.start_drop = 3'd3;
    idle(1);
    next_evt.rx.open_start = 1'b1;
    idle(1);
    command(3, 0, 1'b0, 0, 0);
    reg_read(12'h200, rdata);
    reg_check(A_IRQ_STATUS, 32'h13);
    reg_write(A_IRQ_ENABLE, 32'h7F);

    // Clear with the byte lane off leaves the bits
    reg_write(A_IRQ_STATUS, 32'h7F, 4'hE);
    reg_check(A_IRQ_STATUS, 32'h13);

    // Event in the cycle of the clearing write
    for (int bit_index = IRQ_WIN_DROP; bit_index < IRQ_BITS; bit_index++) begin
      access_evt = '{default: '0};
      case (bit_index)
        IRQ_WIN_DROP: access_evt.rx.fifo_drop = 3'd7;
        IRQ_RES_DROP: access_evt.res_drop = 2'd1;
        IRQ_RX_BREAK: access_evt.rx.start_drop = 3'd1;
        IRQ_ORPHAN:   access_evt.rx.orphan = 4'd1;
        default:      access_evt.commit = 1'b1;
      endcase
      access_evt_armed = 1'b1;
      reg_write(A_IRQ_STATUS, 32'h7F);
      mask = IRQ_BITS'(1 << bit_index);
      reg_check(A_IRQ_STATUS, 32'(mask));
      if (irq !== 1'b1) fail("o_irq low after an event met its clear");
      reg_write(A_IRQ_STATUS, 32'(mask));
      reg_check(A_IRQ_STATUS, 32'h0);
    end
    reg_write(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_counters();
    logic [31:0] rdata;
    events_on  = 1'b1;
    traffic_on = 1'b1;
    repeat (400) begin
      case (rnd() % 4)
        0: reg_read(A_CNT0 + 12'(4 * (rnd() % COUNTER_COUNT)), rdata);
        1: reg_read(A_IRQ_STATUS, rdata);
        2: reg_write(A_IRQ_STATUS, rnd(), 4'(rnd()));
        default: idle(rnd_range(1, 8));
      endcase
    end
    events_on = 1'b0;
    drain();
    read_all();
    reg_write(A_IRQ_STATUS, 32'h7F);
  endtask

  task automatic test_commit();
    next_evt.commit = 1'b1;
    idle(2);
    reg_check(A_COMMIT_STATUS, 32'h11);
    reg_check(A_EPOCH, 32'h0);

    // Strobe while a CMD write completes
    fill_data();
    commit_in_access = 1'b1;
    command(T_PORT, 0, 1'b1, 0, 3);
    commit_in_access = 1'b1;
    command(T_TCAM, 1, 1'b1, 4, 17);
    commit_in_access = 1'b1;
    command(T_UCODE, 0, 1'b0, 11, 15);
    commit_in_access = 1'b1;
    command(3, 0, 1'b0, 0, 0);
    read_all();
    reg_write(A_IRQ_STATUS, 32'h7F);
  endtask

  // Reset cut into a CMD access at the given cycle of its access phase
  task automatic cmd_with_reset(int table_id, bit write, int step, int index, int reset_cycle,
                                bit access_in_first_cycle, bit hold_in_reset);
    logic [31:0] rdata;
    logic        slverr;
    fill_data();
    reg_write(A_IRQ_STATUS, 32'h7F);
    reg_write(A_IRQ_ENABLE, 32'h7F);
    next_evt.rx.orphan = 4'd1;
    idle(2);
    apb_setup(A_CMD, 1'b1, {19'd0, 5'(index), 4'(step), write, 1'b0, 2'(table_id)}, 4'hF);
    cycle();
    penable = 1'b1;
    repeat (reset_cycle) cycle();
    rst_n = 1'b0;
    if (hold_in_reset) cycle();
    apb_release();
    idle(3);
    if (access_in_first_cycle) begin
      // Setup phase in the last reset cycle, access phase in the first cycle after it
      apb_setup(A_VERSION, 1'b0, 32'h0, 4'h0);
      cycle();
      rst_n   = 1'b1;
      penable = 1'b1;
      cycle();
      if (s_pready !== 1'b1 || s_prdata !== VERSION_VALUE) fail("access phase after reset failed");
      apb_release();
      cycle();
    end else begin
      rst_n = 1'b1;
      apb_access(A_ID, 1'b0, 32'h0, 4'h0, rdata, slverr);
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
    command(T_TCAM, 0, 1'b0, 6, 9);
    read_data_regs();
    command(T_UCODE, 0, 1'b0, 2, 4);
    read_data_regs();
    command(T_PORT, 0, 1'b0, 0, 5);
    read_data_regs();

    // Write in the first cycle after reset
    reset_block(3);
    apb_access(A_CTRL, 1'b1, 32'h1, 4'hF, rdata, slverr);
    reg_check(A_CTRL, 32'h1);
    reset_block(2);
    read_all();
  endtask

  // CTRL write with no idle cycle after it, returns its access cycle
  task automatic ctrl_write(bit parse_en, output int access_cycle);
    apb_setup(A_CTRL, 1'b1, {31'd0, parse_en}, 4'hF);
    cycle();
    penable      = 1'b1;
    access_cycle = cyc;
    cycle();
    if (s_pready !== 1'b1 || s_pslverr !== 1'b0) fail("CTRL write not completed at once");
    apb_release();
  endtask

  // Legal port table write with nothing in flight, setup phase in this cycle
  task automatic lock_probe(output bit accepted);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(A_CMD, 1'b1, {19'd0, 5'd3, 4'd0, 1'b1, 1'b1, 2'(T_PORT)}, 4'hF, rdata, slverr);
    accepted = !slverr;
  endtask

  // Command lock history across a short reset. The expected verdicts come
  // from the register description, not from the model, so both are checked.
  task automatic test_lock_reset();
    int access_cycle;
    int first_high;
    bit accepted;
    int lengths[2] = '{1, 3};
    fill_data();

    // No reset: locked for CMD_LOCK cycles after the cycle that cleared PARSE_EN
    for (int distance = 1; distance <= CMD_LOCK + 2; distance++) begin
      ctrl_write(1'b1, access_cycle);
      idle(2);
      ctrl_write(1'b0, access_cycle);
      while (cyc < access_cycle + distance) cycle();
      lock_probe(accepted);
      if (accepted != (distance > CMD_LOCK))
        fail($sformatf("CMD %0d cycles after PARSE_EN cleared: %0s", distance,
                       accepted ? "accepted" : "rejected"));
      lock_checks++;
    end

    // Reset right after PARSE_EN was cleared, or while it is still set
    foreach (lengths[index]) begin
      for (int still_set = 0; still_set < 2; still_set++) begin
        ctrl_write(1'b1, access_cycle);
        idle(2);
        if (still_set == 0) ctrl_write(1'b0, access_cycle);
        reset_block(lengths[index]);
        first_high = cyc;
        lock_probe(accepted);
        if (!accepted)
          fail($sformatf("CMD in the first cycle after a %0d-cycle reset rejected (PARSE_EN %0s)",
                         lengths[index], still_set ? "set at reset" : "cleared before reset"));
        if (first_high - access_cycle > CMD_LOCK) fail("reset case outside the lock window");
        lock_checks++;
      end
    end
    reg_write(A_IRQ_STATUS, 32'h7F);
    read_all();
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);

    mapped_list = {
      A_ID,
      A_VERSION,
      A_CTRL,
      A_STATUS,
      A_IRQ_STATUS,
      A_IRQ_ENABLE,
      A_EPOCH,
      A_INFLIGHT,
      A_COMMIT_STATUS,
      A_COMMIT_SEQ,
      A_CMD
    };
    for (int word = 0; word < DATA_WORDS; word++) mapped_list.push_back(A_DATA0 + 12'(4 * word));
    for (int index = 0; index < COUNTER_COUNT; index++)
    mapped_list.push_back(A_CNT0 + 12'(4 * index));
    ro_list = {A_ID, A_VERSION, A_STATUS, A_EPOCH, A_INFLIGHT, A_COMMIT_STATUS, A_COMMIT_SEQ};
    for (int index = 0; index < COUNTER_COUNT; index++) ro_list.push_back(A_CNT0 + 12'(4 * index));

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
    model_busy         = 1'b0;
    request_expected   = 1'b0;
    request_seen       = 1'b0;
    response_cycle     = -1;
    response_data      = '0;
    set_and_clear      = 0;
    first_cycle_access = 0;
    reset_completions  = 0;
    lock_checks        = 0;
    reset_last         = 1'b1;
    setup_last         = 1'b0;
    reject_count       = '{0, 0, 0, 0, 0};
    accept_count       = '{default: 0};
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

    @(negedge clk);
    idle(5);
    rst_n = 1'b1;

    test_reset_values();
    test_ro_writes();
    test_unmapped();
    test_tables();
    test_pstrb();
    test_rejects();
    test_interrupts();
    test_counters();
    test_commit();
    test_reset();
    test_lock_reset();
    idle(10);

    // Every check was reached
    if (reject_count[CMD_PARSE_EN] == 0) fail("no CMD rejected for PARSE_EN");
    if (reject_count[CMD_INFLIGHT] == 0) fail("no CMD rejected for packets in flight");
    if (reject_count[CMD_ILLEGAL] == 0) fail("no CMD rejected as illegal");
    for (int table_id = 0; table_id < 3; table_id++) begin
      if (accept_count[table_id][0] == 0 || accept_count[table_id][1] == 0) begin
        fail($sformatf("table %0d not both read and written", table_id));
      end
    end
    if (set_and_clear < 5) fail("IRQ set and clear in one cycle not reached for every event");
    if (first_cycle_access == 0) fail("no APB access in the first cycle after reset");
    if (reset_completions == 0) fail("no CMD write completed in the first reset cycle");
    if (lock_checks != CMD_LOCK + 6) fail("command lock cases not all reached");

    $display("cycles %0d, CMD accepted %0d, rejected %0d/%0d/%0d (PARSE_EN/in flight/illegal)",
             cyc, reject_count[CMD_ACCEPT], reject_count[CMD_PARSE_EN], reject_count[CMD_INFLIGHT],
             reject_count[CMD_ILLEGAL]);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_nwl_cfg failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
