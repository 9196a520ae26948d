// =============================================================================
// nwl_tb_pkg.sv : Top-level testbench drivers, monitor and scoreboard
// =============================================================================

package nwl_tb_pkg;
  import nwl_pkg::*;
  import nwl_tb_regs_pkg::*;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  import "DPI-C" function int nwl_model_load(input string path);
  import "DPI-C" function int nwl_model_load_bank(
    input int    bank,
    input string path
  );
  import "DPI-C" function int nwl_model_apb_len();
  import "DPI-C" function void nwl_model_apb_op(
    input  int idx,
    output int addr,
    output int data
  );
  import "DPI-C" function int unsigned nwl_model_crc(input int bank);
  import "DPI-C" function int nwl_model_check(
    input  int bank,
    output int rule,
    output int step,
    output int index
  );
  import "DPI-C" function void nwl_model_parse(
    input  int          bank,
    input  bit [1023:0] window,
    input  int          win_len,
    input  int          long_pkt,
    input  int          port,
    input  int          prog_ok,
    input  int          rx_error,
    output bit [ 511:0] key,
    output bit [ 191:0] map,
    output int          map_count,
    output int          end_offset,
    output int          exc_kind,
    output int          exc_step,
    output int          exc_type,
    output int          exc_offset
  );
  import "DPI-C" function int nwl_model_rewrite(
    input int bank,
    input int seed,
    input int count,
    input int legal
  );
  import "DPI-C" function int nwl_model_version(
    input int bank,
    input int version
  );
  import "DPI-C" function int nwl_model_copy_bank(
    input int dst,
    input int src
  );
  import "DPI-C" function int nwl_model_list_bank(input int bank);
  import "DPI-C" function int nwl_model_stamp(
    input  int bank,
    input  int step,
    output int version
  );
  import "DPI-C" function int nwl_model_late(
    input  int          bank,
    input  bit [1023:0] window,
    input  int          win_len,
    input  int          long_pkt,
    input  int          port,
    input  int          split,
    output int          steps
  );
  import "DPI-C" function int nwl_model_steps(
    input int          bank,
    input bit [1023:0] window,
    input int          win_len,
    input int          long_pkt,
    input int          port,
    input int          prog_ok,
    input int          rx_error
  );
  import "DPI-C" function int nwl_case_load(input string path);
  import "DPI-C" function int nwl_case_count();
  import "DPI-C" function int nwl_case_len(input int idx);
  import "DPI-C" function int nwl_case_port(input int idx);
  import "DPI-C" function int nwl_case_byte(
    input int idx,
    input int pos
  );
  import "DPI-C" function int nwl_pcap_load(
    input string pcap_path,
    input string offsets_path
  );
  import "DPI-C" function int nwl_pcap_count();
  import "DPI-C" function int nwl_pcap_len(input int idx);
  import "DPI-C" function int nwl_pcap_port(input int idx);
  import "DPI-C" function int nwl_pcap_byte(
    input int idx,
    input int pos
  );
  import "DPI-C" function int nwl_pcap_check_map(
    input int           idx,
    input bit   [191:0] map,
    input int           map_count
  );
  import "DPI-C" function int nwl_pcap_check_csum(
    input int idx,
    input int exc_kind,
    input int exc_offset
  );

  // ===========================================================================
  // Register fields
  // ===========================================================================
  localparam bit [31:0] STATUS_PARSE_EN = 32'h1;
  localparam bit [31:0] STATUS_DONE = 32'h2;
  localparam bit [31:0] STATUS_CHECK_BUSY = 32'h8;
  localparam bit [31:0] BANK_STATUS_RESET = 32'h2;

  localparam bit [31:0] IRQ_TBL_ERR = 32'h001;
  localparam bit [31:0] IRQ_ADDR_ERR = 32'h002;
  localparam bit [31:0] IRQ_WIN_DROP = 32'h004;
  localparam bit [31:0] IRQ_RES_DROP = 32'h008;
  localparam bit [31:0] IRQ_RX_BREAK = 32'h010;
  localparam bit [31:0] IRQ_ORPHAN = 32'h020;
  localparam bit [31:0] IRQ_COMMIT_REFUSED = 32'h040;
  localparam bit [31:0] IRQ_DRAIN_DONE = 32'h080;
  localparam bit [31:0] IRQ_CHECK_DONE = 32'h100;
  localparam bit [31:0] IRQ_ECC_CORR = 32'h200;
  localparam bit [31:0] IRQ_ECC_UNCORR = 32'h400;
  localparam bit [31:0] IRQ_ALL = 32'h7FF;

  // COMMIT_CTRL and CHECK_CTRL fields
  localparam bit [31:0] COMMIT_STROBE = 32'h100;
  localparam bit [31:0] CHECK_START = 32'h1;

  // CMD fields
  localparam bit [31:0] CMD_BANK = 32'h4;
  localparam bit [31:0] CMD_WRITE = 32'h8;
  localparam bit [31:0] CMD_KEY_MASK = 32'h1FF3;
  localparam bit [31:0] CMD_MASK = 32'h1FFF;

  // ===========================================================================
  // Testbench constants
  // ===========================================================================
  localparam int CLOCK_HIGH_PS = 1563;
  localparam int CLOCK_LOW_PS = 1562;
  localparam int SETTLE_PS = 100;
  localparam int TEST_PHASE_PS = 200;
  localparam int LATENCY_LIMIT = 120;
  localparam int GAP_MAX = 65535;
  localparam int MAP_BITS = MAP_COUNT * 16;
  localparam int LINE_QUARTERS = 625;
  localparam int FRAME_OVERHEAD = 20;
  localparam int TOKEN_CAP = 18;
  localparam int RING_BEATS = 1024;
  localparam int LOOKAHEAD_BEATS = 24;
  localparam int ERROR_SHOW = 40;
  localparam int APB_WAIT_LIMIT = 64;
  localparam int CMD_WAIT_MAX = 4;
  localparam int READY_RING = 65536;
  localparam int DROP_SPAN_FIRST = 40;
  localparam int DROP_SPAN_LAST = LATENCY_LIMIT;
  localparam int STEPS_ENTERED_MAX = MAP_COUNT;
  localparam int STEP_BEFORE_FIRST = 15;
  localparam int STEPS_EXIT_MIN = STEP_COUNT * STEP_CYCLES;
  localparam int DRAIN_LIMIT = LATENCY_LIMIT;

  // Start beat to result with the window complete in its start beat and no
  // queueing, and the longest queueing in the window FIFO under the contract
  localparam int LATENCY_FIXED = 105;
  localparam int QUEUE_WAIT_LIMIT = 9;

  // ===========================================================================
  // Records
  // ===========================================================================
  typedef struct packed {
    logic [SEG_COUNT-1:0]                 valid;
    logic [SEG_COUNT-1:0]                 start;
    logic [SEG_COUNT-1:0]                 last;
    logic [SEG_COUNT-1:0][EMPTY_BITS-1:0] empty;
    logic [SEG_COUNT-1:0]                 error;
    logic [SEG_COUNT-1:0][PORT_BITS-1:0]  port;
    logic [SEG_COUNT-1:0][SEG_BITS-1:0]   data;
  } nwl_beat_t;

  typedef enum int {
    FATE_ARRIVE,
    FATE_MAY_LOSE,
    FATE_LOSE
  } nwl_fate_e;

  typedef struct {
    int unsigned       seq;
    bit                complete;
    bit [WIN_BITS-1:0] window;
    int                len;
    bit                long_pkt;
    bit                rx_error;
    int                port;
    bit                prog_ok;
    bit [EPOCH_BITS-1:0] epoch;
    longint            start_beat;
    int                window_wait;
    int                queue_wait;
    int                engine;
    int                start_seg;
    bit                fifo_drop;
  } nwl_window_t;

  typedef struct {
    int unsigned       seq;
    nwl_fate_e         fate;
    longint            start_beat;
    bit [WIN_BITS-1:0] window;
    int                len;
    bit                long_pkt;
    bit                rx_error;
    bit                prog_ok;
    bit [EPOCH_BITS-1:0] epoch;
    int                port;
    bit [KEY_BITS-1:0] key;
    bit [MAP_BITS-1:0] map;
    int                map_count;
    int                end_offset;
    int                exc_kind;
    int                exc_step;
    int                exc_type;
    int                exc_offset;
    int                window_wait;
    int                queue_wait;
    int                engine;
  } nwl_expect_t;

  typedef struct {
    longint start_beat;
    longint taken;
  } nwl_delivery_t;

  // Window kept or lost, as the scoreboard saw it
  typedef struct {
    int unsigned         seq;
    bit [EPOCH_BITS-1:0] epoch;
    longint              start_beat;
    longint              done_beat;
    bit                  kept;
  } nwl_fate_log_t;

  // Packet as the in-flight count sees it: bank, start, completion or drop
  // beat, and for a kept window the earliest cycle it can leave the steps
  typedef struct {
    int unsigned seq;
    int          bank;
    longint      start_beat;
    longint      done_beat;
    bit          kept;
    longint      exit_min;
  } nwl_flight_t;

  // Accepted strobe and the rise of o_commit_done that ended its drain
  typedef struct {
    longint              strobe;
    bit [EPOCH_BITS-1:0] epoch;
    longint              rise;
  } nwl_drain_log_t;

  typedef enum int {
    READY_HIGH,
    READY_RANDOM,
    READY_STALL
  } nwl_ready_e;

  // ===========================================================================
  // Error log
  // ===========================================================================
  class nwl_log;
    static int     errors = 0;
    static int     shown  = 0;
    static longint cycle  = 0;
    static string  scope  = "";

    static function void error(string text);
      errors++;
      if (shown < ERROR_SHOW) begin
        shown++;
        $display("ERROR cycle %0d: %s%s", cycle, scope, text);
        if (shown == ERROR_SHOW) $display("ERROR further errors are counted only");
      end
    endfunction

    static function void note(string text);
      $display("NOTE  cycle %0d: %s%s", cycle, scope, text);
    endfunction
  endclass

  // ===========================================================================
  // Seeded generator
  // ===========================================================================
  class nwl_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      repeat (8) void'(next());
    endfunction

    function bit [63:0] next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      bit [63:0] value;
      if (limit == 0) return 0;
      value = next();
      return value[63:32] % limit;
    endfunction

    function int range(int low, int high);
      return low + int'(below($unsigned(high - low + 1)));
    endfunction

    function bit percent(int chance);
      return below(100) < $unsigned(chance);
    endfunction

    function bit [SEG_BITS-1:0] wide();
      bit [SEG_BITS-1:0] value;
      for (int i = 0; i < SEG_BITS / 64; i++) value[i*64+:64] = next();
      return value;
    endfunction
  endclass

  // ===========================================================================
  // Packet
  // ===========================================================================
  class nwl_packet;
    int       len;
    int       port;
    int       error_segment;
    bit [7:0] bytes         [];

    function new(int len_bytes, int port_number);
      len = len_bytes;
      port = port_number;
      error_segment = -1;
      bytes = new[len_bytes];
    endfunction

    function int segments();
      return (len + SEG_BYTES - 1) / SEG_BYTES;
    endfunction
  endclass

  // ===========================================================================
  // Packet contents: protocol stacks, truncated to the frame size
  // ===========================================================================
  class nwl_pkt_gen;
    nwl_rng rng;
    bit [7:0] header[$];
    int tunnel_pct;

    function new(nwl_rng source);
      rng = source;
      tunnel_pct = 45;
    endfunction

    function nwl_packet make(int len, int port);
      nwl_packet pkt = new(len, port);
      int        choice;
      header.delete();
      choice = int'(rng.below(100));
      if (choice < tunnel_pct) put_tunnel();
      else if (choice < 92) put_ethernet(1);
      for (int i = 0; i < len; i++) pkt.bytes[i] = (i < header.size()) ? header[i] : 8'(rng.next());
      if (rng.percent(3)) begin
        int position = rng.below((len < 64) ? len : 64);
        pkt.bytes[position] = pkt.bytes[position] ^ 8'(1 << rng.below(8));
      end
      return pkt;
    endfunction

    function nwl_packet make_case(int idx);
      nwl_packet pkt = new(nwl_case_len(idx), nwl_case_port(idx));
      for (int i = 0; i < pkt.len; i++) pkt.bytes[i] = 8'(nwl_case_byte(idx, i));
      return pkt;
    endfunction

    function nwl_packet make_pcap(int idx);
      nwl_packet pkt = new(nwl_pcap_len(idx), nwl_pcap_port(idx));
      for (int i = 0; i < pkt.len; i++) pkt.bytes[i] = 8'(nwl_pcap_byte(idx, i));
      return pkt;
    endfunction

    // Byte helpers
    function void put8(int value);
      header.push_back(8'(value));
    endfunction

    function void put16(int value);
      put8(value >> 8);
      put8(value);
    endfunction

    function void put32(bit [31:0] value);
      put16(int'(value[31:16]));
      put16(int'(value[15:0]));
    endfunction

    function void put_random(int count);
      for (int i = 0; i < count; i++) put8(int'(rng.below(256)));
    endfunction

    function void put_mac();
      if (rng.percent(5)) repeat (6) put8('hFF);
      else put_random(6);
    endfunction

    // IPv4 checksum over the header bytes put so far, unless the drawn field
    // value is a multiple of 8, which keeps that random (wrong) value. The
    // field is drawn as before, so the random stream does not change.
    function void seal_ipv4(int start, int drawn);
      int unsigned sum = 0;
      int          last = start + 4 * int'(header[start][3:0]);
      if (drawn % 8 == 0) return;
      header[start+10] = 8'h00;
      header[start+11] = 8'h00;
      for (int i = start; i + 1 < last && i + 1 < header.size(); i += 2)
        sum += {header[i], header[i+1]};
      while (sum > 32'hFFFF) sum = (sum & 32'hFFFF) + (sum >> 16);
      header[start+10] = 8'(~sum >> 8);
      header[start+11] = 8'(~sum);
    endfunction

    // QinQ, MPLS and VXLAN stack, mostly exact, at times one header off
    function void put_tunnel();
      int labels = rng.percent(90) ? 3 : rng.range(1, 4);
      int start;
      int drawn;
      put_mac();
      put_mac();
      put16(rng.percent(50) ? 'h8100 : 'h88A8);
      put16(int'(rng.below(65536)));
      put16(rng.percent(97) ? 'h8100 : 'h0800);
      put16(int'(rng.below(65536)));
      put16(rng.percent(97) ? 'h8847 : 'h8848);
      for (int i = 0; i < labels; i++) begin
        put32({20'(rng.next() >> 44), 3'(rng.below(8)), (i == labels - 1), 8'(rng.range(1, 255))});
      end
      start = header.size();
      put8(rng.percent(95) ? 'h45 : 'h46);
      put8(int'(rng.below(256)));
      put16(rng.range(100, 1500));
      put32(32'(rng.next()));
      put8(rng.range(1, 255));
      put8(rng.percent(97) ? 17 : 6);
      drawn = int'(rng.below(65536));
      put16(drawn);
      put32(32'(rng.next()));
      put32(32'(rng.next()));
      seal_ipv4(start, drawn);
      put16(int'(rng.below(65536)));
      put16(rng.percent(97) ? 4789 : 4790);
      put16(rng.range(8, 1400));
      put16(int'(rng.below(65536)));
      put8(rng.percent(97) ? 'h08 : 'h00);
      put_random(3);
      put_random(3);
      put8(0);
      put_mac();
      put_mac();
      put16(rng.percent(95) ? 'h0800 : 'h86DD);
      start = header.size();
      put8(rng.percent(95) ? 'h45 : 'h47);
      put8(int'(rng.below(256)));
      put16(rng.range(40, 1400));
      put32(32'(rng.next()));
      put8(rng.range(1, 255));
      put8(rng.percent(50) ? 6 : 17);
      drawn = int'(rng.below(65536));
      put16(drawn);
      put32(32'(rng.next()));
      put32(32'(rng.next()));
      seal_ipv4(start, drawn);
      put_random(12);
      put8((rng.percent(80) ? 5 : rng.range(0, 15)) << 4);
      put_random(7);
    endfunction

    // Link layer
    function void put_ethernet(bit outer);
      int tags;
      int choice;
      put_mac();
      put_mac();
      tags = 0;
      if (rng.percent(outer ? 30 : 10)) tags = rng.percent(35) ? 2 : 1;
      if (outer && rng.percent(4)) tags = rng.range(3, 11);
      for (int t = 0; t < tags; t++) begin
        put16((t < tags - 1 && rng.percent(50)) ? 'h88A8 : 'h8100);
        put16(int'(rng.below(65536)));
      end
      choice = int'(rng.below(100));
      if (outer && choice < 12) begin
        put16('h8847);
        put_mpls();
      end else if (choice < 55) begin
        put16('h0800);
        put_ipv4(outer);
      end else if (choice < 80) begin
        put16('h86DD);
        put_ipv6(outer);
      end else if (choice < 88) begin
        put16('h0806);
        put_arp();
      end else begin
        put16(int'(rng.below(65536)));
      end
    endfunction

    function void put_mpls();
      int labels = rng.percent(85) ? rng.range(1, 4) : rng.range(5, 12);
      int choice;
      for (int i = 0; i < labels; i++) begin
        put32({20'(rng.next() >> 44), 3'(rng.below(8)), (i == labels - 1), 8'(rng.range(1, 255))});
      end
      choice = int'(rng.below(100));
      if (choice < 50) put_ipv4(1);
      else if (choice < 90) put_ipv6(1);
      else put_random(16);
    endfunction

    function void put_arp();
      put16(1);
      put16('h0800);
      put8(6);
      put8(4);
      put16(rng.range(1, 2));
      put_random(20);
    endfunction

    // Network layer
    function int pick_l4();
      int choice = int'(rng.below(100));
      if (choice < 35) return 6;
      if (choice < 72) return 17;
      if (choice < 85) return 1;
      if (choice < 89) return 51;
      if (choice < 93) return 58;
      return int'(rng.below(256));
    endfunction

    function void put_ipv4(bit outer);
      int ihl = rng.percent(80) ? 5 : rng.range(6, 15);
      int proto = pick_l4();
      int start = header.size();
      int drawn;
      put8('h40 | ihl);
      put8(int'(rng.below(256)));
      put16(rng.range(20, 1500));
      put16(int'(rng.below(65536)));
      if (rng.percent(5)) put16(rng.range(1, 8191) | (rng.range(0, 1) << 13));
      else put16(rng.percent(50) ? 'h4000 : 0);
      put8(rng.range(1, 255));
      put8(proto);
      drawn = int'(rng.below(65536));
      put16(drawn);
      put32(32'(rng.next()));
      put32(32'(rng.next()));
      for (int i = 0; i < (ihl - 5) * 4; i++) put8(rng.percent(70) ? 1 : int'(rng.below(256)));
      seal_ipv4(start, drawn);
      put_l4(proto, outer);
    endfunction

    function void put_ipv6(bit outer);
      int ext_count = rng.percent(30) ? rng.range(1, 3) : 0;
      int ext_code[3];
      int proto = pick_l4();
      int code_table[4] = '{0, 43, 60, 44};
      for (int i = 0; i < ext_count; i++) ext_code[i] = code_table[rng.below(4)];
      put32(32'h6000_0000 | 32'(rng.below(1 << 20)));
      put16(rng.range(8, 1400));
      put8((ext_count > 0) ? ext_code[0] : proto);
      put8(rng.range(1, 255));
      put_random(32);
      for (int i = 0; i < ext_count; i++) begin
        int next_header = (i + 1 < ext_count) ? ext_code[i+1] : proto;
        if (ext_code[i] == 44) begin
          put8(next_header);
          put8(0);
          put16(rng.percent(20) ? int'(rng.below(65536)) : int'(rng.below(2)));
          put32(32'(rng.next()));
        end else begin
          int ext_units = rng.range(0, 2);
          put8(next_header);
          put8(ext_units);
          put_random(8 * (ext_units + 1) - 2);
        end
      end
      put_l4(proto, outer);
    endfunction

    // Transport and above
    function void put_l4(int proto, bit outer);
      case (proto)
        6: begin
          int data_offset = rng.percent(80) ? 5 : rng.range(6, 15);
          put_random(12);
          put8(data_offset << 4);
          put8(int'(rng.below(256)));
          put_random(6);
          for (int i = 0; i < (data_offset - 5) * 4; i++)
          put8(rng.percent(60) ? 1 : int'(rng.below(256)));
        end
        17: begin
          int choice = int'(rng.below(100));
          int port_number;
          if (outer && choice < 30) port_number = 4789;
          else if (choice < 38) port_number = rng.range(16384, 32767);
          else if (choice < 45) port_number = 5004;
          else if (choice < 55) port_number = 53;
          else port_number = int'(rng.below(65536));
          put16(int'(rng.below(65536)));
          put16(port_number);
          put16(rng.range(8, 1400));
          put16(int'(rng.below(65536)));
          if (port_number == 4789) begin
            put8('h08);
            put_random(3);
            put_random(3);
            put8(0);
            put_ethernet(0);
          end else if (port_number == 5004) begin
            put8('h80);
            put8(int'(rng.below(128)));
            put_random(10);
          end else if (port_number >= 16384 && port_number < 32768) begin
            int csrc_count = rng.percent(70) ? 0 : rng.range(1, 15);
            put8((rng.percent(90) ? 'h80 : (int'(rng.below(4)) << 6)) | csrc_count);
            put8(int'(rng.below(256)));
            put_random(10 + 4 * csrc_count);
          end
        end
        51: begin
          int next_header = pick_l4();
          int length = rng.range(1, 6);
          put8(next_header);
          put8(length);
          put16(0);
          put_random(4 * (length + 2) - 4);
          put_l4(next_header, outer);
        end
        1, 58: begin
          int type_table[4] = '{0, 3, 8, 11};
          put8(type_table[rng.below(4)]);
          put8(int'(rng.below(16)));
          put_random(6);
        end
        default: put_random(8);
      endcase
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard by sequence number
  // ===========================================================================
  class nwl_scoreboard;
    nwl_expect_t pending          [ $];
    int          live;
    longint      results;
    longint      lost;
    longint      lost_reset;
    longint      lost_since_reset;
    longint      latency_min;
    longint      latency_max;
    bit          latency_check;
    longint      exc_count        [16];
    int          detail_shown;
    int          scapy_of_seq     [int unsigned];
    longint      scapy_checked;
    longint      scapy_csum_checked;
    longint      fixed_min;
    longint      fixed_max;
    longint      wait_max;

    // Window FIFO wait of every result as the latency shows it, less the
    // window's own beats and the fixed part, held to a limit when one is set
    int          queue_limit;
    longint      queued_min;
    longint      queued_max;
    longint      queued_over;

    // Ready history, so that a result drop is accepted only near a stall.
    // Beyond the contract a window can wait longer than the latency limit
    // allows, so the span can take the window and queue waits on top.
    bit          judge_drops;
    bit          span_by_wait;
    longint      drops_excused;
    longint      ready_low_total;
    longint      ready_low_upto   [READY_RING];
    longint      ready_last;

    // Steps entered by the model, per delivered result
    int          depth_of_seq     [int unsigned];
    longint      depth_seen       [STEPS_ENTERED_MAX+1];
    longint      depth_stalled    [STEPS_ENTERED_MAX+1];
    longint      depth_held       [STEPS_ENTERED_MAX+1];

    // Latency by steps entered, over results with ready high from the start
    // beat to the first valid cycle. With fixed_check set, every result must
    // take exactly LATENCY_FIXED plus its window beats and its queue wait.
    bit          depth_by_model;
    bit          fixed_check;
    longint      fixed_checked;
    longint      fixed_wrong;
    longint      fixed_window_late;
    longint      fixed_queued;
    longint      depth_timed      [STEPS_ENTERED_MAX+1];
    longint      depth_lat_min    [STEPS_ENTERED_MAX+1];
    longint      depth_lat_max    [STEPS_ENTERED_MAX+1];
    longint      depth_fixed_min  [STEPS_ENTERED_MAX+1];
    longint      depth_fixed_max  [STEPS_ENTERED_MAX+1];

    // Every window by sequence number, kept or lost
    bit          fate_log;
    nwl_fate_log_t fates          [$];

    // Cycle by which each packet had left the steps or been dropped: the
    // first valid cycle of its own result or of the next result delivered
    bit          track_resolve;
    longint      resolved_at      [int unsigned];

    // Gaps that cover both a window dropped in receive and a result lost
    // after the steps
    longint      gaps_mixed;
    longint      gaps_receive;

    // Ready and lanes of every cycle, and the cycle each result was taken
    bit          rate_log;
    longint      rate_base;
    byte         lanes_of_cycle   [$];
    nwl_delivery_t deliveries     [$];
    longint      resumes;
    longint      resumes_single;
    longint      rate_cycles;
    longint      rate_burst_max;

    // Results as delivered, for a test that checks them on its own
    bit          keep_results;
    nwl_result_t kept             [$];

    function new();
      latency_min = -1;
      latency_max = -1;
      fixed_min = -1;
      fixed_max = -1;
      ready_last = -1;
      queue_limit = -1;
      queued_min = -1;
      queued_max = -1;
      foreach (depth_lat_min[d]) begin
        depth_lat_min[d] = -1;
        depth_lat_max[d] = -1;
        depth_fixed_min[d] = -1;
        depth_fixed_max[d] = -1;
      end
    endfunction

    function void note_ready(longint now, bit ready);
      if (!ready) ready_low_total++;
      ready_low_upto[now%READY_RING] = ready_low_total;
      ready_last = now;
    endfunction

    // A result reaches the result FIFO DROP_SPAN_FIRST to DROP_SPAN_LAST
    // cycles after its start beat, and a full FIFO has room again within a
    // few cycles of i_res_ready rising, because it then drains two results a
    // cycle. A drop is therefore excused only when ready was low in that span.
    function bit drop_excused(nwl_expect_t entry);
      longint first = entry.start_beat + DROP_SPAN_FIRST;
      longint last = entry.start_beat + DROP_SPAN_LAST;
      longint low_before;
      if (!judge_drops) return 0;
      if (span_by_wait) last += entry.window_wait + entry.queue_wait;
      if (last > ready_last) last = ready_last;
      if (first - 1 <= ready_last - READY_RING || first > last) begin
        nwl_log::error($sformatf("drop of seq %0d cannot be judged from the ready history",
                                 entry.seq));
        return 1;
      end
      low_before = ready_low_upto[(first-1)%READY_RING];
      if (ready_low_upto[last%READY_RING] == low_before) return 0;
      drops_excused++;
      return 1;
    endfunction

    // Ready low in some cycle from first to last, -1 when out of the history
    function int ready_low_in(longint first, longint last);
      if (first - 1 <= ready_last - READY_RING || first > last || last > ready_last) return -1;
      return int'(ready_low_upto[last%READY_RING] != ready_low_upto[(first-1)%READY_RING]);
    endfunction

    function void push(nwl_expect_t entry);
      pending.push_back(entry);
      if (entry.fate != FATE_LOSE) live++;
    endfunction

    function void reset();
      lost_reset += pending.size();
      pending.delete();
      live = 0;
      lost_since_reset = 0;
    endfunction

    function nwl_expect_t pop();
      nwl_expect_t entry = pending.pop_front();
      if (entry.fate != FATE_LOSE) live--;
      return entry;
    endfunction

    function void check(nwl_result_t res, longint seen);
      nwl_expect_t entry;
      int unsigned index;
      int unsigned gap_expected;
      longint      latency;
      longint      fixed;
      int          lost_receive;
      int          lost_after;

      if (pending.size() == 0) begin
        nwl_log::error($sformatf("result seq %0d arrived with no packet outstanding", res.seq));
        return;
      end
      index = res.seq - pending[0].seq;
      if (index >= pending.size()) begin
        nwl_log::error($sformatf(
                       "result seq %0d out of order: oldest outstanding %0d, %0d outstanding",
                       res.seq,
                       pending[0].seq,
                       pending.size()
                       ));
        return;
      end

      // Losses ahead of this result
      lost_receive = 0;
      lost_after = 0;
      for (int unsigned i = 0; i < index; i++) begin
        entry = pop();
        if (entry.fate == FATE_ARRIVE && !drop_excused(entry))
          nwl_log::error($sformatf("seq %0d lost but the test allows no loss for it", entry.seq));
        if (fate_log) fates.push_back(fate_of(entry, 0));
        if (track_resolve) resolved_at[entry.seq] = seen;
        if (entry.fate == FATE_LOSE) lost_receive++;
        else lost_after++;
        lost++;
        lost_since_reset++;
      end
      if (lost_receive != 0) gaps_receive++;
      if (lost_receive != 0 && lost_after != 0) gaps_mixed++;
      gap_expected = (index > GAP_MAX) ? GAP_MAX : index;
      if (res.gap != gap_expected)
        nwl_log::error($sformatf("seq %0d gap %0d, expected %0d", res.seq, res.gap, gap_expected));

      entry = pop();
      if (entry.fate == FATE_LOSE)
        nwl_log::error($sformatf("seq %0d delivered, expected dropped", res.seq));
      if (track_resolve) resolved_at[res.seq] = seen;
      entry = adjust(entry, seen);
      compare(entry, res);
      if (keep_results) kept.push_back(res);
      if (fate_log) fates.push_back(fate_of(entry, 1));
      if (scapy_of_seq.exists(res.seq)) begin
        if (nwl_pcap_check_map(scapy_of_seq[res.seq], 192'(res.map), int'(res.map_count)) != 0)
          nwl_log::error($sformatf("seq %0d header map differs from Scapy's offsets", res.seq));
        scapy_checked++;
        case (nwl_pcap_check_csum(scapy_of_seq[res.seq], int'(res.exc.kind), int'(res.exc.offset)))
          -1: ;
          0: scapy_csum_checked++;
          default: begin
            nwl_log::error($sformatf("seq %0d exception %0d disagrees with Scapy's checksum verdict",
                                     res.seq, res.exc.kind));
            scapy_csum_checked++;
          end
        endcase
      end

      latency = seen - entry.start_beat;
      if (latency_min < 0 || latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      fixed = latency - entry.window_wait - entry.queue_wait;
      if (fixed_min < 0 || fixed < fixed_min) fixed_min = fixed;
      if (fixed > fixed_max) fixed_max = fixed;
      if (entry.queue_wait > wait_max) wait_max = entry.queue_wait;
      if (queue_limit >= 0) begin
        longint queued = latency - entry.window_wait - LATENCY_FIXED;
        if (queued_min < 0 || queued < queued_min) queued_min = queued;
        if (queued > queued_max) queued_max = queued;
        if (queued > queue_limit || entry.queue_wait > queue_limit) queued_over++;
        if (queued > queue_limit || queued < 0 || entry.queue_wait > queue_limit)
          nwl_log::error($sformatf(
                         "seq %0d waited %0d cycles in the window FIFO (%0d by the reference), limit %0d",
                         res.seq, queued, entry.queue_wait, queue_limit));
      end
      if (latency_check && latency > LATENCY_LIMIT)
        nwl_log::error($sformatf(
                       "seq %0d latency %0d cycles, limit %0d", res.seq, latency, LATENCY_LIMIT));
      if (fixed_check) check_fixed(res, entry, latency);
      results++;
      exc_count[res.exc.kind]++;

      // The result is taken in the cycle of this call. The depth given by
      // the test assumes a clean window, so an exception sets it instead.
      if (depth_of_seq.exists(res.seq)) begin
        int depth = depth_of_seq[res.seq];
        depth_of_seq.delete(res.seq);
        if (res.exc.kind != 0)
          depth = (int'(res.exc.step) == STEP_BEFORE_FIRST) ? 0 : int'(res.exc.step) + 1;
        depth_seen[depth]++;
        if (ready_low_in(entry.start_beat, ready_last) == 1) depth_stalled[depth]++;
        if (seen < ready_last) depth_held[depth]++;
        if (ready_low_in(entry.start_beat, seen) == 0) depth_latency(depth, latency, fixed);
      end else if (depth_by_model) begin
        nwl_log::error($sformatf("seq %0d delivered without a parse depth", res.seq));
      end
      if (rate_log) begin
        nwl_delivery_t delivery;
        delivery.start_beat = entry.start_beat;
        delivery.taken = ready_last;
        deliveries.push_back(delivery);
      end
    endfunction

    // Start beat to first valid cycle against the Design Description,
    // section 4.2: the fixed total, one cycle for each beat the window
    // takes after its start beat, and the specified window FIFO queue
    function void check_fixed(nwl_result_t res, nwl_expect_t entry, longint latency);
      longint expected = LATENCY_FIXED + entry.window_wait + entry.queue_wait;
      if (ready_low_total != 0) begin
        fixed_wrong++;
        nwl_log::error($sformatf("seq %0d: i_res_ready was low in a test of the fixed latency",
                                 res.seq));
        return;
      end
      fixed_checked++;
      if (entry.window_wait != 0) fixed_window_late++;
      if (entry.queue_wait != 0) fixed_queued++;
      if (latency != expected) begin
        fixed_wrong++;
        nwl_log::error($sformatf(
                       "seq %0d latency %0d cycles, expected %0d (fixed %0d, window beats %0d, queue wait %0d)",
                       res.seq, latency, expected, LATENCY_FIXED, entry.window_wait,
                       entry.queue_wait));
      end
    endfunction

    function void depth_latency(int depth, longint latency, longint fixed);
      depth_timed[depth]++;
      if (depth_lat_min[depth] < 0 || latency < depth_lat_min[depth])
        depth_lat_min[depth] = latency;
      if (latency > depth_lat_max[depth]) depth_lat_max[depth] = latency;
      if (depth_fixed_min[depth] < 0 || fixed < depth_fixed_min[depth])
        depth_fixed_min[depth] = fixed;
      if (fixed > depth_fixed_max[depth]) depth_fixed_max[depth] = fixed;
    endfunction

    // Latency and its fixed part by steps entered (d12 entered step 11).
    // With compare set, every depth must show the fixed part LATENCY_FIXED
    // alone, which both programs share, over at least two depths.
    function void depth_latency_report(string test_name, bit compare);
      string text = "";
      int    depths = 0;
      foreach (depth_timed[d]) begin
        if (depth_timed[d] == 0) continue;
        depths++;
        text = {text, $sformatf(" d%0d=%0d:%0d-%0d:%0d-%0d", d, depth_timed[d], depth_lat_min[d],
                                depth_lat_max[d], depth_fixed_min[d], depth_fixed_max[d])};
      end
      $display("METRIC test=%s latency_by_steps%s", test_name, text);
      if (fixed_check)
        $display(
            "METRIC test=%s fixed_checked=%0d fixed_wrong=%0d window_late=%0d queued=%0d fixed=%0d",
            test_name, fixed_checked, fixed_wrong, fixed_window_late, fixed_queued, LATENCY_FIXED);
      if (!compare) return;
      if (depths < 2)
        nwl_log::error($sformatf("latency recorded for %0d parse depths, at least 2 needed",
                                 depths));
      if (fixed_check && fixed_checked == 0)
        nwl_log::error("no result was held to the fixed latency");
      foreach (depth_timed[d])
        if (depth_timed[d] != 0 &&
            (depth_fixed_min[d] != LATENCY_FIXED || depth_fixed_max[d] != LATENCY_FIXED))
          nwl_log::error($sformatf(
                         "%0d steps entered: fixed latency part %0d to %0d cycles over %0d results, specified %0d",
                         d, depth_fixed_min[d], depth_fixed_max[d], depth_timed[d], LATENCY_FIXED));
    endfunction

    function nwl_fate_log_t fate_of(nwl_expect_t entry, bit kept);
      nwl_fate_log_t record;
      record.seq = entry.seq;
      record.epoch = entry.epoch;
      record.start_beat = entry.start_beat;
      record.done_beat = entry.start_beat + entry.window_wait;
      record.kept = kept;
      return record;
    endfunction

    // Expectation as it stands when the result is seen, for tests whose
    // outcome depends on when the packet read the tables
    virtual function nwl_expect_t adjust(nwl_expect_t entry, longint seen);
      return entry;
    endfunction

    function void note_lanes(longint now, bit ready, logic [1:0] valid);
      if (!rate_log) return;
      if (lanes_of_cycle.size() == 0) rate_base = now;
      lanes_of_cycle.push_back(byte'({ready, 1'b0, valid}));
    endfunction

    // Valid lanes of logged cycles, with L marking ready low
    function string lane_trace(int first, int last);
      string text = "";
      for (int i = first; i <= last; i++) begin
        if (i < 0 || i >= lanes_of_cycle.size()) continue;
        text = {text, $sformatf(" %s%0d", lanes_of_cycle[i][3] ? "" : "L",
                                int'(lanes_of_cycle[i][0]) + int'(lanes_of_cycle[i][1]))};
      end
      return text;
    endfunction

    // After a stall the stream must resume at two results a cycle (Interface
    // Specification, section 4.1). A result whose start beat lies at least
    // LATENCY_LIMIT cycles back has reached the result FIFO, because ready
    // gates only the output and skid registers. So while two or more such
    // results are still to be taken, every cycle of the ready run after its
    // first must show both lanes. The first cycle shows the held lanes.
    function void check_resume_rate(string test_name);
      int     taken_index = 0;
      int     started = 0;
      int     waiting;
      int     lanes;
      int     violations = 0;
      bit     ready;
      bit     ready_before = 1;
      bit     active = 0;
      longint burst = 0;
      longint stall = 0;
      longint now;

      for (int i = 0; i < lanes_of_cycle.size(); i++) begin
        now = rate_base + i;
        ready = lanes_of_cycle[i][3];
        lanes = int'(lanes_of_cycle[i][0]) + int'(lanes_of_cycle[i][1]);
        while (taken_index < deliveries.size() && deliveries[taken_index].taken < now)
          taken_index++;
        while (started < deliveries.size() &&
               deliveries[started].start_beat <= now - LATENCY_LIMIT)
          started++;
        waiting = (started > taken_index) ? started - taken_index : 0;

        if (!ready) begin
          active = 0;
          stall = ready_before ? 1 : stall + 1;
        end else if (!ready_before) begin
          active = (waiting >= 2);
          burst = 0;
          if (active) begin
            resumes++;
            if (lanes < 2) resumes_single++;
          end
        end else if (active) begin
          if (waiting < 2) begin
            active = 0;
          end else begin
            rate_cycles++;
            burst++;
            if (burst > rate_burst_max) rate_burst_max = burst;
            if (lanes != 2) begin
              violations++;
              nwl_log::error($sformatf(
                             "cycle %0d: %0d lanes valid with ready high, %0d results waiting, %0d cycles after ready rose, %0d cycles of ready low before, lanes from cycle %0d on:%s",
                             now, lanes, waiting, burst, stall, now - burst - 3,
                             lane_trace(i - int'(burst) - 3, i + 3)));
            end
          end
        end
        ready_before = ready;
      end
      $display(
          "METRIC test=%s resumes=%0d resumes_single=%0d rate_cycles=%0d rate_run_max=%0d rate_short=%0d",
          test_name, resumes, resumes_single, rate_cycles, rate_burst_max, violations);
      if (resumes == 0 || rate_cycles == 0)
        nwl_log::error("no stall ended with results waiting, so the resume rate was not checked");
    endfunction

    function void compare(nwl_expect_t exp, nwl_result_t res);
      int bad = 0;
      string where = $sformatf("seq %0d", exp.seq);

      if (int'(res.port) != exp.port) begin
        nwl_log::error($sformatf("%s port %0d, expected %0d", where, res.port, exp.port));
        bad++;
      end
      if (res.epoch != exp.epoch) begin
        nwl_log::error($sformatf("%s epoch %0d, expected %0d", where, res.epoch, exp.epoch));
        bad++;
      end
      if (res.key != exp.key) begin
        for (int i = 0; i < KEY_BYTES; i++) begin
          if (res.key[i*8+:8] != exp.key[i*8+:8]) begin
            nwl_log::error(
                $sformatf(
                "%s key byte %0d is %02h, expected %02h", where, i, res.key[i*8+:8], exp.key[i*8+:8]
                ));
            break;
          end
        end
        bad++;
      end
      if (MAP_BITS'(res.map) != exp.map) begin
        for (int i = 0; i < MAP_COUNT; i++) begin
          if (res.map[i] != exp.map[i*16+:16]) begin
            nwl_log::error(
                $sformatf(
                "%s map entry %0d is %04h, expected %04h", where, i, res.map[i], exp.map[i*16+:16]
                ));
            break;
          end
        end
        bad++;
      end
      if (int'(res.map_count) != exp.map_count) begin
        nwl_log::error($sformatf(
                       "%s map_count %0d, expected %0d", where, res.map_count, exp.map_count));
        bad++;
      end
      if (int'(res.end_offset) != exp.end_offset) begin
        nwl_log::error($sformatf(
                       "%s end_offset %0d, expected %0d", where, res.end_offset, exp.end_offset));
        bad++;
      end
      if (int'(res.exc.kind) != exp.exc_kind || int'(res.exc.step) != exp.exc_step ||
          int'(res.exc.hdr_type) != exp.exc_type || int'(res.exc.offset) != exp.exc_offset) begin
        nwl_log::error($sformatf(
                       "%s exception %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                       where,
                       res.exc.kind,
                       res.exc.step,
                       res.exc.hdr_type,
                       res.exc.offset,
                       exp.exc_kind,
                       exp.exc_step,
                       exp.exc_type,
                       exp.exc_offset
                       ));
        bad++;
      end
      if (bad != 0 && detail_shown < 6) begin
        detail_shown++;
        $display(
            "  stimulus seq %0d: start beat %0d port %0d win_len %0d long %0d rx_error %0d prog_ok %0d epoch %0d",
            exp.seq, exp.start_beat, exp.port, exp.len, exp.long_pkt, exp.rx_error, exp.prog_ok,
            exp.epoch);
        $display("  window[0:63]   %s", hex_bytes(exp.window, 0, 64));
        $display("  window[64:127] %s", hex_bytes(exp.window, 64, 64));
      end
    endfunction

    static function string hex_bytes(bit [WIN_BITS-1:0] window, int first, int count);
      string text = "";
      for (int i = first; i < first + count; i++) text = {text, $sformatf("%02h", window[i*8+:8])};
      return text;
    endfunction
  endclass

  // ===========================================================================
  // Address map
  // ===========================================================================
  function automatic bit reg_mapped(bit [11:0] addr);
    bit [11:0] word = {addr[11:2], 2'b00};
    if (word <= REG_CHECK_CRC) return 1;
    if (word >= REG_DATA0 && word <= REG_DATA0 + 12'h2C) return 1;
    if (word == REG_CMD) return 1;
    if (word >= REG_CNT_STARTS && word <= REG_ECC_LOG) return 1;
    if (word >= REG_CNT_KIND0 && word < REG_CNT_KIND0 + 12'(4 * KIND_COUNT)) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // APB request
  // ===========================================================================
  class nwl_apb_req;
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [ 3:0] strb;
    bit        commit;
    bit [31:0] rdata;
    bit        slverr;
    int        waits;
    bit        done;
    bit        in_reset;
    bit        aborted;

    // Setup phase placed by a test in a reset cycle (nwl_apb_driver::access_in_reset)
    bit        setup_in_reset;

    // A microcode read of a word with an uncorrectable error
    bit        ecc_err;

    // Filled in by the commit reference at the setup phase
    longint    setup_cycle;
    bit        judged;
    bit        expect_err;
    bit        expect_read;
    bit [31:0] read_value;
    bit [31:0] read_mask;

    function bit [11:0] word();
      return {addr[11:2], 2'b00};
    endfunction
  endclass

  // ===========================================================================
  // Commit reference: epoch, banks, check, strobes and drains as specified
  // ===========================================================================
  class nwl_commit_ref;
    virtual nwl_tb_if          vif;

    // Epoch and bank state
    bit       [EPOCH_BITS-1:0] epoch;
    bit                        committed      [BANK_COUNT];
    bit                        check_done_bank[BANK_COUNT];
    bit                        check_pass_bank[BANK_COUNT];
    bit       [          31:0] check_crc_bank [BANK_COUNT];

    // Registers
    bit       [           1:0] armed;
    bit       [          31:0] commit_crc;
    bit       [          31:0] cmd_reg;
    bit                        seen;
    bit                        last_accepted;
    bit       [           1:0] last_action;
    bit       [           3:0] last_reason;
    bit       [          31:0] commit_seq;
    bit       [          31:0] irq;
    bit       [          31:0] events;

    // Check in progress and the result registers
    bit                        check_busy;
    longint                    check_first;
    bit                        check_bank;
    bit                        check_done;
    bit                        check_pass;
    bit                        check_result_bank;
    int                        check_rule;
    int                        check_step;
    int                        check_index;
    bit       [          31:0] check_crc;

    // Accepted CMD write not yet completed
    bit                        cmd_busy;

    // Cycles out of reset; the first high cycle is cycle 0
    longint                    high_cycles;

    // Drain after the last accepted strobe
    bit                        draining;
    longint                    strobe_cycle;
    bit       [EPOCH_BITS-1:0] drain_epoch;
    bit                        late_reported;
    longint                    exit_floor     [2**EPOCH_BITS];
    bit       [           1:0] epoch_action   [2**EPOCH_BITS];

    // Drains bounded by the test from the windows it saw kept
    bit                        floor_by_test;
    nwl_drain_log_t            drain_log      [$];

    // Last strobe of the current cycle
    longint                    strobe_now_cycle;
    bit                        strobe_now_accepted;

    // Run figures
    longint                    strobes;
    longint                    accepted_count;
    longint                    reason_count   [16];
    longint                    drains;
    longint                    drain_max;
    longint                    drain_min;
    longint                    checks;
    longint                    cmd_rejects;

    // Strobe counters since reset
    longint                    cnt_commit;
    longint                    cnt_revert;
    longint                    cnt_refused;

    function new(virtual nwl_tb_if bus);
      vif = bus;
      drain_min = -1;
      reset();
    endfunction

    function void reset();
      epoch = 0;
      foreach (committed[b]) begin
        committed[b] = 0;
        check_done_bank[b] = 0;
        check_pass_bank[b] = 0;
        check_crc_bank[b] = 0;
      end
      armed = 0;
      commit_crc = 0;
      cmd_reg = 0;
      seen = 0;
      last_accepted = 0;
      last_action = 0;
      last_reason = 0;
      commit_seq = 0;
      irq = 0;
      check_busy = 0;
      check_done = 0;
      check_pass = 0;
      check_result_bank = 0;
      check_rule = 0;
      check_step = 0;
      check_index = 0;
      check_crc = 0;
      cmd_busy = 0;
      cnt_commit = 0;
      cnt_revert = 0;
      cnt_refused = 0;
      high_cycles = -1;
      draining = 0;
      late_reported = 0;
      strobe_now_cycle = -1;
      foreach (exit_floor[e]) exit_floor[e] = 0;
      foreach (epoch_action[e]) epoch_action[e] = CACT_NONE;
    endfunction

    function bit active();
      return epoch[0];
    endfunction

    function bit shadow();
      return !epoch[0];
    endfunction

    // Packets are parsed when PARSE_EN is set and the active bank is committed
    function bit prog_ok(bit parse_en);
      return parse_en && committed[active()];
    endfunction

    // Step exit of a kept window: dispatch follows its queue wait, then every
    // packet spends eight cycles in each of the twelve steps
    function void note_window(bit [EPOCH_BITS-1:0] window_epoch, longint exit_cycle);
      if (exit_cycle > exit_floor[window_epoch]) exit_floor[window_epoch] = exit_cycle;
    endfunction

    function bit check_in_progress(longint now);
      return check_busy && now >= check_first && now < check_first + CHECK_CYCLES;
    endfunction

    // The shadow bank is in use exactly while o_commit_done is low, except in
    // the first cycle after reset, where the output still shows its reset value
    function bit shadow_in_use();
      if (high_cycles == 0) return 0;
      return !vif.commit_done;
    endfunction

    // Register value as it stands in the setup phase cycle
    function bit predict_read(bit [11:0] word, output bit [31:0] value, output bit [31:0] mask);
      bit in_use = shadow_in_use();
      mask  = 32'hFFFF_FFFF;
      value = 0;
      case (word)
        REG_STATUS: begin
          mask  = STATUS_DONE | STATUS_CHECK_BUSY | 32'hFFFF_FFF0;
          value = (high_cycles == 0 ? 0 : (vif.commit_done ? STATUS_DONE : 0)) |
              (check_busy ? STATUS_CHECK_BUSY : 0);
        end
        REG_EPOCH: value = {23'h0, epoch[0], epoch};
        REG_COMMIT_STATUS: value = {24'h0, last_reason, last_action, last_accepted, seen};
        REG_COMMIT_SEQ: value = commit_seq;
        REG_BANK_STATUS: begin
          value[0] = active();
          value[1+active()] = 1;
          value[1+shadow()] = in_use;
          value[3] = committed[0];
          value[4] = committed[1];
          value[5] = check_done_bank[0] && check_pass_bank[0];
          value[6] = check_done_bank[1] && check_pass_bank[1];
        end
        REG_COMMIT_CRC: value = commit_crc;
        REG_COMMIT_CTRL: value = {30'h0, armed};
        REG_CHECK_CTRL: value = 0;
        REG_CHECK_STATUS: begin
          value[0] = check_busy;
          value[1] = check_done;
          value[2] = check_pass;
          value[3] = check_result_bank;
          value[7:4] = 4'(check_rule);
          value[11:8] = 4'(check_step);
          value[16:12] = 5'(check_index);
        end
        REG_CHECK_CRC: value = check_crc;
        default: return 0;
      endcase
      return 1;
    endfunction

    // Check completion, at the start of the cycle CHECK_CYCLES after the
    // first access cycle of the start
    function void check_complete(longint now);
      int rule;
      int step;
      int index;
      int pass;
      if (!check_busy || now != check_first + CHECK_CYCLES) return;
      pass = nwl_model_check(int'(check_bank), rule, step, index);
      check_busy = 0;
      check_done = 1;
      check_pass = (pass == 1);
      check_result_bank = check_bank;
      check_rule = check_pass ? 0 : rule;
      check_step = check_pass ? 0 : step;
      check_index = check_pass ? 0 : index;
      check_crc = nwl_model_crc(int'(check_bank));
      check_done_bank[check_bank] = 1;
      check_pass_bank[check_bank] = check_pass;
      check_crc_bank[check_bank] = check_crc;
      irq |= IRQ_CHECK_DONE;
      checks++;
    endfunction

    // Strobe in cycle now, with the action armed before the cycle
    function void strobe(longint now, int unsigned next_seq);
      bit [3:0] reason = REASON_NONE;
      bit       bank = shadow();
      strobes++;
      if (armed == CACT_NONE || armed == 2'd3) reason = REASON_NOT_ARMED;
      else if (check_in_progress(now) || cmd_busy) reason = REASON_ACCESS_BUSY;
      else if (armed == CACT_COMMIT) begin
        if (shadow_in_use()) reason = REASON_BANK_IN_USE;
        else if (!check_done_bank[bank]) reason = REASON_NOT_CHECKED;
        else if (!check_pass_bank[bank]) reason = REASON_CHECK_FAILED;
        else if (commit_crc != check_crc_bank[bank]) reason = REASON_CRC_MISMATCH;
      end else if (!committed[bank]) reason = REASON_NO_REVERT;

      seen = 1;
      last_action = (armed == 2'd3) ? 2'd0 : armed;
      last_accepted = (reason == REASON_NONE);
      last_reason = reason;
      reason_count[reason]++;
      strobe_now_cycle = now;
      strobe_now_accepted = last_accepted;
      if (last_accepted) begin
        if (armed == CACT_COMMIT) cnt_commit++;
        else cnt_revert++;
        if (armed == CACT_COMMIT) committed[bank] = 1;
        drain_epoch = epoch;
        epoch++;
        exit_floor[epoch] = 0;
        epoch_action[epoch] = armed;
        commit_seq = next_seq;
        draining = 1;
        late_reported = 0;
        strobe_cycle = now;
        accepted_count++;
        nwl_log::note($sformatf("strobe accepted, %0s, epoch %0d, COMMIT_SEQ %0d",
                                (armed == CACT_COMMIT) ? "COMMIT" : "REVERT", epoch, next_seq));
      end else begin
        irq |= IRQ_COMMIT_REFUSED;
        cnt_refused++;
      end
      armed = CACT_NONE;
    endfunction

    // CMD write or check start decided in its setup phase, after a strobe of
    // the same cycle
    function void setup(nwl_apb_req req, longint now);
      bit [31:0] command;
      bit        refuse;
      bit        strobe_accepted = (strobe_now_cycle == now) && strobe_now_accepted;
      int        table_id;
      int        step;
      int        index;

      req.setup_cycle = now;
      req.judged = 0;
      req.expect_read = 0;
      if (!req.write) begin
        if (!reg_mapped(req.word())) irq |= IRQ_ADDR_ERR;
        req.expect_read = predict_read(req.word(), req.read_value, req.read_mask);
        return;
      end

      if (!reg_mapped(req.word())) irq |= IRQ_ADDR_ERR;
      if (req.word() == REG_CMD) begin
        for (int b = 0; b < 4; b++) command[b*8+:8] = req.strb[b] ? req.wdata[b*8+:8] : cmd_reg[b*8+:8];
        command &= CMD_MASK;
        table_id = int'(command[1:0]);
        step = int'(command[7:4]);
        index = int'(command[12:8]);
        refuse = strobe_accepted || check_in_progress(now) || command[2] == active() ||
            shadow_in_use() || table_id == 3 ||
            (table_id != 2 && step >= STEP_COUNT) ||
            (table_id == 0 && index >= UC_DEPTH) || (table_id == 2 && index >= PORT_COUNT);
        req.judged = 1;
        req.expect_err = refuse;
        if (refuse) begin
          irq |= IRQ_TBL_ERR;
          cmd_rejects++;
          return;
        end
        cmd_reg = command;
        cmd_busy = 1;
        if (command[3]) begin
          committed[command[2]] = 0;
          check_done_bank[command[2]] = 0;
          check_pass_bank[command[2]] = 0;
        end
      end else if (req.word() == REG_CHECK_CTRL && req.strb[0] && req.wdata[0]) begin
        refuse = strobe_accepted || check_busy || shadow_in_use();
        req.judged = 1;
        req.expect_err = refuse;
        if (refuse) begin
          irq |= IRQ_TBL_ERR;
          return;
        end
        check_busy = 1;
        check_first = now + 1;
        check_bank = shadow();
      end
    endfunction

    // A transfer set up in the last reset cycle has no effect, except that a
    // CMD write or a check start sets TBL_ERR (section 7), taken in its
    // access cycle, the first cycle after reset
    function void setup_in_reset(nwl_apb_req req);
      if (req.write && (req.word() == REG_CMD ||
                        (req.word() == REG_CHECK_CTRL && req.strb[0] && req.wdata[0])))
        irq |= IRQ_TBL_ERR;
    endfunction

    // Register writes take effect at the end of the first access cycle
    function void access_first(nwl_apb_req req, longint now);
      bit [31:0] clear = 0;
      if (!req.write) return;
      case (req.word())
        REG_COMMIT_CTRL: begin
          if (!(req.strb[1] && req.wdata[8]) && req.strb[0]) armed = req.wdata[1:0];
        end
        REG_COMMIT_CRC: begin
          for (int b = 0; b < 4; b++) if (req.strb[b]) commit_crc[b*8+:8] = req.wdata[b*8+:8];
        end
        REG_CHECK_CTRL: begin
          if (req.judged && !req.expect_err) check_done = 0;
        end
        REG_IRQ_STATUS: begin
          for (int b = 0; b < 4; b++) if (req.strb[b]) clear[b*8+:8] = req.wdata[b*8+:8];
          irq &= ~clear;
        end
        default: ;
      endcase
    endfunction

    // Completion of a transfer
    function void complete(nwl_apb_req req);
      string what;
      if (req.in_reset || req.aborted) return;
      if (req.write && req.word() == REG_CMD) cmd_busy = 0;
      if (req.judged && req.slverr != (req.expect_err || req.ecc_err)) begin
        what = (req.word() == REG_CMD) ? $sformatf("CMD write %08h", req.wdata) : "check start";
        nwl_log::error($sformatf(
                       "%s with setup phase in cycle %0d: PSLVERR %b, expected %b (epoch %0d, o_commit_done %0s, check %0s)",
                       what, req.setup_cycle, req.slverr, req.expect_err || req.ecc_err, epoch,
                       draining ? "low" : "high", check_busy ? "busy" : "idle"));
      end
      if (req.expect_read && ((req.rdata ^ req.read_value) & req.read_mask) != 0)
        nwl_log::error($sformatf("read of %03h with setup phase in cycle %0d: %08h, expected %08h",
                                 req.word(), req.setup_cycle, req.rdata & req.read_mask,
                                 req.read_value & req.read_mask));
    endfunction

    // o_commit_done against the drain: low from the cycle after an accepted
    // strobe, high again no earlier than STAMP_LAG cycles after the old bank
    // stopped being active and the last packet of the old epoch could have
    // left the steps, and within DRAIN_LIMIT cycles of the strobe
    function void watch_done(longint now);
      bit     done = vif.commit_done;
      longint floor;
      longint took;
      if (high_cycles == 0) begin
        if (done) nwl_log::error("o_commit_done high in the first cycle after reset");
        return;
      end
      if (!draining) begin
        if (!done) nwl_log::error("o_commit_done low with no drain in progress");
        return;
      end
      if (now == strobe_cycle + 1) begin
        if (done) nwl_log::error($sformatf(
                                 "o_commit_done still high in the cycle after the strobe of cycle %0d",
                                 strobe_cycle));
        return;
      end
      if (now <= strobe_cycle) return;
      took = now - strobe_cycle;
      if (!done) begin
        if (took > DRAIN_LIMIT && !late_reported) begin
          nwl_log::error($sformatf("drain after the strobe of cycle %0d lasts more than %0d cycles",
                                   strobe_cycle, DRAIN_LIMIT));
          late_reported = 1;
        end
        return;
      end
      // The receive reference cannot tell which windows a full window FIFO
      // drops, so under drops the test bounds the rise after the run
      floor = strobe_cycle + 1 + STAMP_LAG;
      if (!floor_by_test && exit_floor[drain_epoch] > floor) floor = exit_floor[drain_epoch];
      if (floor_by_test) drain_log.push_back('{strobe_cycle, drain_epoch, now});
      if (now < floor)
        nwl_log::error($sformatf(
                       "o_commit_done rose in cycle %0d, %0d cycles after the strobe, before the old epoch %0d could drain (cycle %0d)",
                       now, took, drain_epoch, floor));
      draining = 0;
      drains++;
      if (took > drain_max) drain_max = took;
      if (drain_min < 0 || took < drain_min) drain_min = took;
      irq |= IRQ_DRAIN_DONE;
    endfunction

    // One cycle out of reset, after the drivers have set the inputs. A read
    // sees the registers before the events of its setup phase cycle, and a
    // CMD write or check start is judged after a strobe of that cycle.
    function void step(longint now, nwl_apb_req setup_req, nwl_apb_req access_req, bit pin,
                       int unsigned next_seq);
      bit local_strobe;
      bit [31:0] irq_before;
      high_cycles++;
      watch_done(now);
      irq_before = irq;
      check_complete(now);
      if (setup_req != null && !setup_req.write) setup(setup_req, now);
      local_strobe = access_req != null && access_req.write &&
          access_req.word() == REG_COMMIT_CTRL && access_req.strb[1] && access_req.wdata[8];
      if (pin || local_strobe) strobe(now, next_seq);
      if (setup_req != null && setup_req.write) setup(setup_req, now);

      // An event in the cycle of a clearing write leaves its bit set
      events = irq & ~irq_before;
      if (access_req != null) access_first(access_req, now);
      irq |= events;
    endfunction
  endclass

  // ===========================================================================
  // Receive reference: starts, windows and contract breaks as specified
  // ===========================================================================
  class nwl_rx_ref;
    nwl_scoreboard                sb;
    nwl_commit_ref                cref;
    bit                           loss_allowed;

    bit                           open;
    bit                           collecting;
    int                           segs;
    bit            [WIN_BITS-1:0] window;
    bit                           error;
    int                           port;
    bit                           prog_ok;
    bit          [EPOCH_BITS-1:0] epoch;
    int unsigned                  seq;
    longint                       start_beat;
    int unsigned                  next_seq;
    nwl_window_t                  events           [$];

    longint                       starts;
    longint                       start_drops;
    longint                       rx_breaks;
    longint                       orphans;
    longint                       starts_total;
    longint                       first_start_beat;
    longint                       last_start_beat;
    int                           backlog;
    int                           backlog_max;
    int unsigned                  issued;
    int                           start_seg;

    // Window FIFO at its capacity: a window that finds WFIFO_DEPTH windows
    // still queued after the reads of its beat is dropped, oldest kept first
    bit                           wfifo_exact;
    longint                       win_drops;
    longint                       drops_by_seg     [SEG_COUNT];
    longint                       drops_by_lane    [MAX_STARTS];
    longint                       full_beats_kept;
    longint                       drop_beats       [longint];
    longint                       drop_log         [$];
    longint                       start_log        [$];

    // Every packet for the in-flight bounds, when the test asks for them
    bit                           ledger_on;
    nwl_flight_t                  ledger           [$];

    // Results that a parse with the other bank would change
    bit                           count_sensitive;
    longint                       parsed;
    longint                       sensitive;

    // Results that the last step would change by reading the other bank,
    // and the version stamp of the last step in the epochs of a COMMIT
    bit                           count_late;
    longint                       late_parsed;
    longint                       late_entered;
    longint                       late_sensitive;
    longint                       commit_parsed;
    longint                       commit_stamped;
    longint                       drain_parsed;
    longint                       drain_stamped;

    function new(nwl_scoreboard board, nwl_commit_ref commit_ref);
      sb = board;
      cref = commit_ref;
    endfunction

    function void reset();
      open = 0;
      collecting = 0;
      next_seq = 0;
      starts = 0;
      start_drops = 0;
      rx_breaks = 0;
      orphans = 0;
      backlog = 0;
      issued = 0;
      win_drops = 0;
      drop_log.delete();
      start_log.delete();
      ledger.delete();
    endfunction

    function bit [31:0] irq_expected();
      bit [31:0] bits = 0;
      if (rx_breaks != 0 || start_drops != 0) bits |= IRQ_RX_BREAK;
      if (orphans != 0) bits |= IRQ_ORPHAN;
      return bits;
    endfunction

    // Window FIFO drops and starts up to and including a beat
    function longint drops_upto(longint last);
      int index = drop_log.size();
      while (index > 0 && drop_log[index-1] > last) index--;
      return longint'(index);
    endfunction

    function longint starts_upto(longint last);
      int index = start_log.size();
      while (index > 0 && start_log[index-1] > last) index--;
      return longint'(index);
    endfunction

    function void finish_window(int len, bit long_pkt, bit cut);
      nwl_window_t event_record;
      event_record.seq = seq;
      event_record.complete = 1;
      event_record.window = window;
      if (len < WIN_BYTES) event_record.window &= (WIN_BITS'(1) << (len * 8)) - 1;
      event_record.len = len;
      event_record.long_pkt = long_pkt;
      event_record.rx_error = error | cut;
      event_record.port = port;
      event_record.prog_ok = prog_ok;
      event_record.epoch = epoch;
      event_record.start_beat = start_beat;
      event_record.window_wait = 0;
      event_record.queue_wait = 0;
      event_record.engine = 0;
      event_record.start_seg = start_seg;
      event_record.fifo_drop = 0;
      events.push_back(event_record);
      collecting = 0;
    endfunction

    function void beat(longint now, nwl_beat_t bus, bit parse_en);
      int starts_beat = 0;
      int completions = 0;
      int lane;
      events.delete();

      for (int s = 0; s < SEG_COUNT; s++) begin
        if (!bus.valid[s]) continue;
        if (bus.start[s]) begin
          if (open) begin
            rx_breaks++;
            if (collecting) finish_window(segs * SEG_BYTES, 0, 1);
          end
          starts++;
          starts_total++;
          if (starts_total == 1) first_start_beat = now;
          last_start_beat = now;
          starts_beat++;
          seq = next_seq;
          next_seq++;
          start_beat = now;
          start_seg = s;
          if (wfifo_exact) start_log.push_back(now);
          port = int'(bus.port[s]);
          prog_ok = cref.prog_ok(parse_en);
          epoch = cref.epoch;
          open = 1;
          segs = 0;
          window = '0;
          error = 0;
          collecting = (starts_beat <= MAX_STARTS);
          if (!collecting) begin
            nwl_window_t dropped;
            dropped.seq = seq;
            dropped.complete = 0;
            dropped.window = '0;
            dropped.len = 0;
            dropped.long_pkt = 0;
            dropped.rx_error = 0;
            dropped.port = port;
            dropped.prog_ok = prog_ok;
            dropped.epoch = epoch;
            dropped.start_beat = now;
            dropped.window_wait = 0;
            dropped.queue_wait = 0;
            dropped.engine = 0;
            dropped.start_seg = s;
            dropped.fifo_drop = 0;
            events.push_back(dropped);
            start_drops++;
          end
        end else if (!open) begin
          orphans++;
          continue;
        end
        if (collecting) begin
          window[segs*SEG_BITS+:SEG_BITS] = bus.data[s];
          error = error | bus.error[s];
          segs++;
          if (bus.last[s])
            finish_window((segs - 1) * SEG_BYTES + SEG_BYTES - int'(bus.empty[s]), 0, 0);
          else if (segs == WIN_SEGS) finish_window(WIN_BYTES, 1, 0);
        end
        if (bus.last[s]) open = 0;
      end

      // Window time-out at the end of the fourth beat after the start beat
      if (open && collecting && now >= start_beat + WAIT_LIMIT) begin
        rx_breaks++;
        finish_window(segs * SEG_BYTES, 0, 1);
      end

      // Surplus windows, youngest dropped
      foreach (events[i]) if (events[i].complete) completions++;
      for (int i = events.size() - 1; i >= 0 && completions > MAX_STARTS; i--) begin
        if (events[i].complete) begin
          events[i].complete = 0;
          completions--;
          start_drops++;
        end
      end

      // Window FIFO as specified: kept windows queue, two issue a cycle.
      // The backlog at the start of a beat is what the reads of that cycle
      // leave, so a window is dropped once WFIFO_DEPTH wait ahead of it.
      lane = 0;
      if (wfifo_exact && backlog >= WFIFO_DEPTH - ENGINE_COUNT && completions == ENGINE_COUNT)
        full_beats_kept++;
      foreach (events[i]) begin
        if (events[i].complete && wfifo_exact && backlog >= WFIFO_DEPTH) begin
          events[i].complete = 0;
          events[i].fifo_drop = 1;
          events[i].window_wait = int'(now - events[i].start_beat);
          win_drops++;
          drops_by_seg[events[i].start_seg]++;
          drops_by_lane[lane]++;
          drop_beats[now] = drop_beats.exists(now) ? drop_beats[now] + 1 : 1;
          drop_log.push_back(now);
          lane++;
        end else if (events[i].complete) begin
          lane++;
          events[i].window_wait = int'(now - events[i].start_beat);
          events[i].queue_wait = backlog / 2;
          events[i].engine = int'(issued % 2);
          issued++;
          backlog++;
          cref.note_window(events[i].epoch, now + events[i].queue_wait + STEPS_EXIT_MIN);
        end
      end
      backlog = (backlog > 2) ? backlog - 2 : 0;
      if (backlog > backlog_max) backlog_max = backlog;

      foreach (events[i]) begin
        sb.push(expect_of(events[i]));
        if (ledger_on) begin
          nwl_flight_t flight;
          flight.seq = events[i].seq;
          flight.bank = int'(events[i].epoch[0]);
          flight.start_beat = events[i].start_beat;
          flight.done_beat = now;
          flight.kept = events[i].complete;
          flight.exit_min = now + events[i].queue_wait + STEPS_EXIT_MIN;
          ledger.push_back(flight);
        end
      end
    endfunction

    function nwl_expect_t expect_of(nwl_window_t record);
      nwl_expect_t                entry;
      bit          [KEY_BITS-1:0] key;
      bit          [MAP_BITS-1:0] map;
      int map_count, end_offset, exc_kind, exc_step, exc_type, exc_offset;

      entry.seq = record.seq;
      entry.start_beat = record.start_beat;
      entry.fate = FATE_LOSE;
      entry.window = '0;
      entry.len = 0;
      entry.long_pkt = 0;
      entry.rx_error = 0;
      entry.prog_ok = 0;
      entry.epoch = record.epoch;
      entry.port = 0;
      entry.key = '0;
      entry.map = '0;
      entry.map_count = 0;
      entry.end_offset = 0;
      entry.exc_kind = 0;
      entry.exc_step = 0;
      entry.exc_type = 0;
      entry.exc_offset = 0;
      entry.window_wait = record.window_wait;
      entry.queue_wait = record.queue_wait;
      entry.engine = record.engine;
      if (!record.complete) return entry;
      nwl_model_parse(int'(record.epoch[0]), record.window, record.len, int'(record.long_pkt), record.port,
                      int'(record.prog_ok), int'(record.rx_error), key, map, map_count, end_offset,
                      exc_kind, exc_step, exc_type, exc_offset);

      // The model parses only with a loaded bank, but a packet without a
      // program reads no table: RX_ERROR or NO_PROGRAM before step 0
      if (exc_kind < 0 && !record.prog_ok) begin
        key = '0;
        map = '0;
        map_count = 0;
        end_offset = 0;
        exc_kind = record.rx_error ? EXC_RX_ERROR : EXC_NO_PROGRAM;
        exc_step = STEP_BEFORE_FIRST;
        exc_type = 0;
        exc_offset = 0;
      end
      if (count_sensitive && record.prog_ok) begin
        bit [KEY_BITS-1:0] other_key;
        bit [MAP_BITS-1:0] other_map;
        int other_count, other_end, other_kind, other_step, other_type, other_offset;
        nwl_model_parse(int'(!record.epoch[0]), record.window, record.len, int'(record.long_pkt),
                        record.port, 1, int'(record.rx_error), other_key, other_map, other_count,
                        other_end, other_kind, other_step, other_type, other_offset);
        parsed++;
        if (other_kind >= 0 && (other_key != key || other_map != map || other_count != map_count ||
                                other_end != end_offset || other_kind != exc_kind ||
                                other_step != exc_step || other_type != exc_type ||
                                other_offset != exc_offset))
          sensitive++;
      end
      if (count_late && record.prog_ok && !record.rx_error) late_count(record, key);
      if (sb.depth_by_model && !sb.depth_of_seq.exists(record.seq)) begin
        int steps = nwl_model_steps(int'(record.epoch[0]), record.window, record.len,
                                    int'(record.long_pkt), record.port, int'(record.prog_ok),
                                    int'(record.rx_error));
        if (steps < 0) nwl_log::error($sformatf("no parse depth for seq %0d", record.seq));
        else sb.depth_of_seq[record.seq] = steps;
      end
      entry.fate = loss_allowed ? FATE_MAY_LOSE : FATE_ARRIVE;
      entry.window = record.window;
      entry.len = record.len;
      entry.long_pkt = record.long_pkt;
      entry.rx_error = record.rx_error;
      entry.prog_ok = record.prog_ok;
      entry.port = record.port;
      entry.key = key;
      entry.map = map;
      entry.map_count = map_count;
      entry.end_offset = end_offset;
      entry.exc_kind = exc_kind;
      entry.exc_step = exc_step;
      entry.exc_type = exc_type;
      entry.exc_offset = exc_offset;
      return entry;
    endfunction

    // The steps entered go to the scoreboard, which counts them when the
    // result is delivered. A packet started within DRAIN_LIMIT cycles of the
    // strobe of its epoch counts as started during the drain.
    function void late_count(nwl_window_t record, bit [KEY_BITS-1:0] key);
      int bank = int'(record.epoch[0]);
      int steps;
      int late;
      int stamp_byte;
      int version;
      int other_version;
      bit stamped;
      late = nwl_model_late(bank, record.window, record.len, int'(record.long_pkt), record.port,
                            STEP_COUNT - 1, steps);
      if (late < 0) begin
        nwl_log::error($sformatf("no split parse for seq %0d", record.seq));
        return;
      end
      sb.depth_of_seq[record.seq] = steps;
      late_parsed++;
      if (steps == STEP_COUNT) late_entered++;
      if (late == 1) late_sensitive++;
      if (cref.epoch_action[record.epoch] != CACT_COMMIT) return;

      stamp_byte = nwl_model_stamp(bank, STEP_COUNT - 1, version);
      void'(nwl_model_stamp(1 - bank, STEP_COUNT - 1, other_version));
      stamped = stamp_byte >= 0 && int'(key[stamp_byte*8+:8]) == version &&
          version != other_version;
      commit_parsed++;
      if (stamped) commit_stamped++;
      if (record.epoch == cref.epoch && record.start_beat <= cref.strobe_cycle + DRAIN_LIMIT) begin
        drain_parsed++;
        if (stamped) drain_stamped++;
      end
    endfunction
  endclass

  // ===========================================================================
  // Segment bus driver with a 400 Gb/s line model
  // ===========================================================================
  class nwl_seg_driver;
    nwl_rng     rng;
    nwl_pkt_gen gen;
    nwl_beat_t  ring          [RING_BEATS];
    longint     drive_next;
    longint     next_free;
    longint     line_quarters;
    int         tokens;
    longint     token_beat;
    int         token_starts;
    int         align_next;
    longint     placed;

    // Traffic profile
    int         pending;
    int         size_min;
    int         size_max;
    int         small_pct;
    int         short_pct;
    int         short_len;
    int         jumbo_pct;
    int         jumbo_max;
    int         align;
    bit         line_rate;
    bit         contract;
    int         idle_pct;
    int         idle_beat_pct;
    int         error_pct;
    bit         garbage;

    function new(nwl_rng source);
      rng = source;
      gen = new(source);
      tokens = TOKEN_CAP;
      token_beat = -1;
      contract = 1;
      line_rate = 1;
      align = -1;
      size_min = 64;
      size_max = 64;
      jumbo_max = 9216;
      foreach (ring[i]) ring[i] = '0;
    endfunction

    // Contract bookkeeping: at most MAX_STARTS starts in a beat, and a token
    // bucket of TOKEN_CAP refilled by two a beat bounds n beats to 2n + 16.
    function int tokens_at(longint beat_number);
      longint refill;
      if (beat_number <= token_beat) return tokens;
      refill = tokens + 2 * (beat_number - token_beat);
      return (refill > TOKEN_CAP) ? TOKEN_CAP : int'(refill);
    endfunction

    function int starts_at(longint beat_number);
      return (beat_number == token_beat) ? token_starts : 0;
    endfunction

    // The refill is read into a local first. Verilator 5.052 clears a member
    // that takes the value of a method call before the method reads it, which
    // emptied the bucket at every new beat.
    function void record_start(longint position);
      longint beat_number = position >> 3;
      int     refilled;
      if (beat_number > token_beat) begin
        refilled = tokens_at(beat_number);
        tokens = refilled;
        token_beat = beat_number;
        token_starts = 0;
      end
      if (tokens > 0) tokens--;
      token_starts++;
    endfunction

    function longint legal_start(longint first);
      longint position = first;
      forever begin
        if (align >= 0) begin
          int target = (align == SEG_COUNT) ? align_next : align;
          while (int'(position % SEG_COUNT) != target) position++;
        end
        if (!contract) return position;
        if (tokens_at(position >> 3) >= 1 && starts_at(position >> 3) < MAX_STARTS) return position;
        position = ((position >> 3) + 1) * SEG_COUNT;
      end
    endfunction

    function longint free_beat(longint now);
      longint beat_number = (next_free + SEG_COUNT - 1) / SEG_COUNT;
      return (beat_number < now + 2) ? now + 2 : beat_number;
    endfunction

    function bit busy(longint now);
      return pending > 0 || next_free > now * SEG_COUNT;
    endfunction

    // Raw segment write
    function void put_seg(longint position, bit start, bit last, int empty, bit error, int port,
                          bit [SEG_BITS-1:0] data);
      longint beat_number = position >> 3;
      int     s = int'(position % SEG_COUNT);
      int     index = int'(beat_number % RING_BEATS);
      if (beat_number < drive_next || beat_number >= drive_next + RING_BEATS) begin
        nwl_log::error($sformatf("testbench: segment %0d placed outside the ring", position));
        return;
      end
      if (ring[index].valid[s]) begin
        nwl_log::error($sformatf("testbench: segment %0d placed twice", position));
        return;
      end
      ring[index].valid[s] = 1;
      ring[index].start[s] = start;
      ring[index].last[s]  = last;
      ring[index].empty[s] = EMPTY_BITS'(empty);
      ring[index].error[s] = error;
      ring[index].port[s]  = PORT_BITS'(port);
      ring[index].data[s]  = data;
      if (position + 1 > next_free) next_free = position + 1;
    endfunction

    // Packet segments at the given positions; the end flag only on the last
    // segment of a packet placed whole
    function void place_at(nwl_packet pkt, longint positions[$], bit with_end = 1);
      int segments = pkt.segments();
      foreach (positions[i]) begin
        bit [SEG_BITS-1:0] data = rng.wide();
        bit                last = with_end && (i == segments - 1);
        for (int k = 0; k < SEG_BYTES; k++)
        if (i * SEG_BYTES + k < pkt.len) data[k*8+:8] = pkt.bytes[i*SEG_BYTES+k];
        put_seg(positions[i], i == 0, last, last ? segments * SEG_BYTES - pkt.len : int'(rng.below(
                32)), i == pkt.error_segment, (i == 0) ? pkt.port : int'(rng.below(8)), data);
      end
      record_start(positions[0]);
      placed++;
    endfunction

    function void place_run(nwl_packet pkt, longint first, int count = -1, bit with_end = 1);
      longint positions                                    [$];
      int     total = (count < 0) ? pkt.segments() : count;
      for (int i = 0; i < total; i++) positions.push_back(first + i);
      place_at(pkt, positions, with_end);
    endfunction

    // Packet placed by the profile
    function void place_auto(nwl_packet pkt, longint now);
      longint positions                                                 [$];
      longint first = next_free;
      longint limit;
      int     segments = pkt.segments();
      int     window_segs = (segments < WIN_SEGS) ? segments : WIN_SEGS;

      if (first < now * SEG_COUNT) first = now * SEG_COUNT;
      if (line_rate) begin
        longint earliest = (line_quarters * SEG_COUNT + LINE_QUARTERS - 1) / LINE_QUARTERS;
        if (first < earliest) first = earliest;
      end
      first = legal_start(first);
      limit = ((first >> 3) + WAIT_LIMIT) * SEG_COUNT + SEG_COUNT - 1;

      positions.push_back(first);
      for (int i = 1; i < segments; i++) begin
        longint position = positions[i-1] + 1;
        if (rng.percent(idle_pct)) position += rng.range(1, (i < window_segs) ? 12 : 3);
        if (i < window_segs) begin
          longint latest = limit - (window_segs - 1 - i);
          if (position > latest) position = latest;
        end else if (rng.percent(idle_beat_pct)) begin
          position += rng.range(SEG_COUNT, 3 * SEG_COUNT);
        end
        positions.push_back(position);
      end
      place_at(pkt, positions, 1);

      // The line runs on its own schedule; a packet that the bus delays is
      // caught up later within the contract. Packets sent off the line
      // schedule leave it alone, so later line-rate packets are not pushed
      // out of the segment ring.
      if (line_rate) line_quarters += 4 * (pkt.len + FRAME_OVERHEAD);
      if (align == SEG_COUNT) align_next = (align_next + 1) % SEG_COUNT;
    endfunction

    // Short frames draw only when asked for, so other profiles keep their
    // random sequence
    function int pick_size();
      if (short_pct != 0 && rng.percent(short_pct)) return short_len;
      if (rng.percent(jumbo_pct)) return rng.range(1519, jumbo_max);
      if (rng.percent(small_pct))
        return rng.range(size_min, (size_min + 96 < size_max) ? size_min + 96 : size_max);
      return rng.range(size_min, size_max);
    endfunction

    function void fill(longint now);
      if (line_quarters < now * LINE_QUARTERS) line_quarters = now * LINE_QUARTERS;
      while (pending > 0 && next_free < (now + LOOKAHEAD_BEATS) * SEG_COUNT) begin
        nwl_packet pkt = gen.make(pick_size(), int'(rng.below(PORT_COUNT)));
        if (rng.percent(error_pct)) pkt.error_segment = int'(rng.below(pkt.segments()));
        place_auto(pkt, now);
        pending--;
      end
    endfunction

    function nwl_beat_t take(longint now);
      int        index = int'(now % RING_BEATS);
      nwl_beat_t bus = ring[index];
      ring[index] = '0;
      for (int s = 0; s < SEG_COUNT; s++) begin
        if (!bus.valid[s]) begin
          bus.data[s] = rng.wide();
          if (garbage) begin
            bus.start[s] = rng.percent(20);
            bus.last[s]  = rng.percent(20);
            bus.error[s] = rng.percent(20);
            bus.empty[s] = EMPTY_BITS'(rng.below(32));
            bus.port[s]  = PORT_BITS'(rng.below(8));
          end
        end
      end
      drive_next = now + 1;
      return bus;
    endfunction
  endclass

  // ===========================================================================
  // Result monitor and ready driver
  // ===========================================================================
  class nwl_res_monitor;
    virtual nwl_tb_if       vif;
    nwl_rng                 rng;
    nwl_scoreboard          sb;
    nwl_ready_e             mode;
    int                     ready_pct;
    int                     low_min,         low_max, high_min, high_max;
    int                     phase_left;
    bit                     ready;
    bit                     held;
    logic             [1:0] held_valid;
    nwl_result_t      [1:0] held_res;
    longint                 seen        [2];
    longint                 idle_cycles;

    function new(virtual nwl_tb_if bus, nwl_rng source, nwl_scoreboard board);
      vif = bus;
      rng = source;
      sb = board;
      mode = READY_HIGH;
      ready = 1;
    endfunction

    function void set_stall(int low_first, int low_last, int high_first, int high_last);
      mode = READY_STALL;
      low_min = low_first;
      low_max = low_last;
      high_min = high_first;
      high_max = high_last;
      phase_left = 0;
    endfunction

    function void drive();
      case (mode)
        READY_HIGH:   ready = 1;
        READY_RANDOM: ready = rng.percent(ready_pct);
        default: begin
          if (phase_left <= 0) begin
            ready = !ready;
            phase_left = ready ? rng.range(high_min, high_max) : rng.range(low_min, low_max);
          end
          phase_left--;
        end
      endcase
      vif.res_ready = ready;
    endfunction

    // A pair shown in the first reset cycle is still a transfer when taken
    function void sample (longint now, bit state_reset);
      logic [1:0] valid = vif.res_valid;

      sb.note_lanes(now, ready && !state_reset, valid);
      if (state_reset) begin
        if (valid != 0) nwl_log::error("o_res_valid set after a clock edge that sampled reset");
        held = 0;
        return;
      end
      if (valid[1] && !valid[0]) nwl_log::error("o_res_valid[1] set without o_res_valid[0]");

      if (held) begin
        if (valid != held_valid) begin
          nwl_log::error(
              $sformatf(
              "o_res_valid changed from %b to %b while i_res_ready was low", held_valid, valid));
          for (int l = 0; l < 2; l++) seen[l] = now;
        end else begin
          for (int l = 0; l < 2; l++)
          if (valid[l] && vif.res[l] != held_res[l])
            nwl_log::error($sformatf("lane %0d data changed while i_res_ready was low", l));
        end
      end else begin
        for (int l = 0; l < 2; l++) seen[l] = now;
      end

      if (valid != 0) begin
        idle_cycles = 0;
        if (ready) begin
          for (int l = 0; l < 2; l++) if (valid[l]) sb.check(vif.res[l], seen[l]);
          held = 0;
        end else begin
          held = 1;
          held_valid = valid;
          held_res = vif.res;
        end
      end else begin
        held = 0;
        if (ready) idle_cycles++;
      end
    endfunction
  endclass

  // ===========================================================================
  // APB4 driver, one transfer state machine stepped every cycle
  // ===========================================================================
  class nwl_apb_driver;
    virtual nwl_tb_if vif;
    nwl_rng           rng;
    nwl_apb_req       queue        [$];
    nwl_apb_req       current;
    int               phase;
    bit               parse_en;
    bit               commit_pulse;
    longint           commit_at;
    bit               rst_driven;
    nwl_commit_ref    cref;

    // Transfer whose setup phase a test places in the reset cycle reset_setup_at
    nwl_apb_req       reset_setup;
    longint           reset_setup_at;

    // Phases driven in the current cycle. The access phase of a transfer set
    // up in reset is reset_access_now, never access_now, as it has no effect.
    nwl_apb_req       setup_now;
    nwl_apb_req       access_now;
    nwl_apb_req       reset_access_now;
    bit               pin_now;
    longint           pin_cycle;
    longint           transfers;
    longint           reset_completions;
    longint           reset_aborts;

    function new(virtual nwl_tb_if bus, nwl_rng source, nwl_commit_ref commit_ref);
      vif = bus;
      rng = source;
      cref = commit_ref;
      commit_at = -1;
      pin_cycle = -1;
    endfunction

    static function bit mapped(bit [11:0] addr);
      return reg_mapped(addr);
    endfunction

    function void drive_idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = rng.percent(50);
      vif.paddr = 12'(rng.below(4096));
      vif.pwdata = 32'(rng.next());
      vif.pstrb = 4'(rng.below(16));
      vif.pprot = 3'(rng.below(8));
    endfunction

    // No transfer starts in reset, except one that a test places there with
    // access_in_reset(). One already under way carries on into the first reset
    // cycle, where it may complete, and is dropped after that. A transfer set
    // up in reset has its access phase in the next cycle, in or out of reset.
    function void drive(bit rst_now, longint now);
      bit was_reset = !rst_driven;
      bit reset_access = phase == 1 && current.setup_in_reset;
      rst_driven = rst_now;
      vif.commit = 0;
      setup_now = null;
      access_now = null;
      reset_access_now = null;
      pin_now = 0;
      if (was_reset && phase == 2) begin
        nwl_log::note($sformatf("APB access to %03h dropped by reset", current.addr));
        current.slverr  = 1;
        current.aborted = 1;
        current.done    = 1;
        reset_aborts++;
        phase = 0;
      end
      if (reset_setup != null && reset_setup_at <= now) begin
        if (reset_setup_at < now || rst_now || phase != 0) begin
          nwl_log::error($sformatf("APB setup phase for %03h could not be placed in cycle %0d",
                                   reset_setup.addr, reset_setup_at));
          reset_setup.slverr  = 1;
          reset_setup.aborted = 1;
          reset_setup.done    = 1;
          reset_setup = null;
        end else begin
          current = reset_setup;
          reset_setup = null;
          current.setup_in_reset = 1;
          current.setup_cycle = now;
          present(current);
          phase = 1;
          return;
        end
      end
      if (!rst_now && was_reset && !reset_access) begin
        drive_idle();
        phase = 0;
        return;
      end
      if ((commit_pulse || commit_at == now) && rst_now) begin
        vif.commit   = 1;
        commit_pulse = 0;
        commit_at    = -1;
      end
      case (phase)
        0: begin
          if (queue.size() == 0 || !rst_now) begin
            drive_idle();
          end else begin
            current = queue.pop_front();
            present(current);
            setup_now = current;
            phase = 1;
          end
        end
        1: begin
          vif.penable = 1;
          if (current.commit && rst_now && !reset_access) vif.commit = 1;
          current.waits = 0;
          if (reset_access) reset_access_now = current;
          else access_now = current;
          phase = 2;
        end
        default: ;
      endcase
      pin_now = vif.commit;
      if (pin_now) pin_cycle = now;
    endfunction

    // Setup phase of a transfer
    function void present(nwl_apb_req req);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = req.write;
      vif.paddr = req.addr;
      vif.pwdata = req.write ? req.wdata : 32'(rng.next());
      vif.pstrb = req.write ? req.strb : 4'h0;
      vif.pprot = 3'(rng.below(8));
    endfunction

    function void sample ();
      if (phase != 2) return;
      if (!vif.pready) begin
        current.waits++;
        if (current.waits > APB_WAIT_LIMIT) begin
          nwl_log::error($sformatf(
                         "APB access to %03h held for %0d cycles", current.addr, current.waits));
          current.slverr = 1;
          current.done = 1;
          phase = 0;
        end
        return;
      end
      current.rdata  = vif.prdata;
      current.slverr = vif.pslverr;
      current.done   = 1;
      transfers++;
      phase = 0;

      // Wait states: none for registers, one to four for an accepted CMD write
      if (current.write && {current.addr[11:2], 2'b00} == REG_CMD) begin
        if (current.waits > CMD_WAIT_MAX)
          nwl_log::error($sformatf("CMD write took %0d wait states", current.waits));
        if (!current.slverr && current.waits < 1)
          nwl_log::error("accepted CMD write completed without a wait state");
      end else if (mapped(current.addr) && current.waits != 0) begin
        nwl_log::error(
            $sformatf("register access to %03h took %0d wait states", current.addr, current.waits));
      end

      // Set up in reset: completed with no effect, in reset or in the first
      // cycle after it
      if (current.setup_in_reset) begin
        current.in_reset = !rst_driven;
        nwl_log::note($sformatf(
                      "APB %0s of %03h set up in reset completes %0s, PSLVERR %b",
                      current.write ? "write" : "read", current.addr,
                      rst_driven ? "in the first cycle after reset" : "in reset", current.slverr));
        return;
      end

      // Completed in the first reset cycle: reads return the data shown, and
      // a write has no effect because reset wins at that edge
      if (!rst_driven) begin
        current.in_reset = 1;
        reset_completions++;
        nwl_log::note($sformatf("APB %0s of %03h completes in the first reset cycle",
                                current.write ? "write" : "read", current.addr));
        return;
      end

      cref.complete(current);

      // PARSE_EN as seen by later start beats
      if (current.write && !current.slverr && current.strb[0] &&
          {current.addr[11:2], 2'b00} == REG_CTRL) begin
        parse_en = current.wdata[0];
        nwl_log::note($sformatf(
                      "CTRL write completes, PARSE_EN %0d from the next start beat", parse_en));
      end
    endfunction

    // Test-side calls, entered and left at the test phase of a cycle
    task automatic access (nwl_apb_req req);
      queue.push_back(req);
      while (!req.done) begin
        @(negedge vif.clk);
        #(TEST_PHASE_PS);
      end
    endtask

    task automatic write(bit [11:0] addr, bit [31:0] data, output bit slverr,
                         input bit [3:0] strb = 4'hF, input bit commit = 0);
      nwl_apb_req req = new();
      req.write  = 1;
      req.addr   = addr;
      req.wdata  = data;
      req.strb   = strb;
      req.commit = commit;
      access (req);
      slverr = req.slverr;
    endtask

    task automatic read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
      nwl_apb_req req = new();
      req.write = 0;
      req.addr  = addr;
      access (req);
      data   = req.rdata;
      slverr = req.slverr;
    endtask

    // Transfer whose setup phase is in cycle setup_at, a reset cycle with no
    // other transfer under way, returning when it has completed or was dropped
    task automatic access_in_reset(nwl_apb_req req, longint setup_at);
      reset_setup = req;
      reset_setup_at = setup_at;
      while (!req.done) begin
        @(negedge vif.clk);
        #(TEST_PHASE_PS);
      end
    endtask
  endclass

  // ===========================================================================
  // Environment: one cycle loop for every driver and monitor
  // ===========================================================================
  class nwl_env;
    virtual nwl_tb_if vif;
    nwl_rng           rng;
    nwl_scoreboard    sb;
    nwl_commit_ref    cref;
    nwl_rx_ref        rx;
    nwl_seg_driver    seg;
    nwl_res_monitor   mon;
    nwl_apb_driver    apb;
    longint           cycle;
    longint           reset_from;
    longint           reset_until;
    bit               rst_prev;
    bit               rst_now;
    longint           cycle_limit;
    longint           watchdog_limit;
    string            test_name;
    bit               stopped;

    // Results transferred since reset, in all and by exception kind
    longint           results_out;
    longint           kind_out          [16];

    function new(virtual nwl_tb_if bus, bit [63:0] seed);
      vif = bus;
      rng = new(seed);
      sb = new();
      cref = new(bus);
      rx = new(sb, cref);
      seg = new(rng);
      mon = new(bus, rng, sb);
      apb = new(bus, rng, cref);
      reset_from = 0;
      reset_until = 0;
      cycle_limit = 1_000_000;
      watchdog_limit = 4000;
    endfunction

    task run_cycles();
      forever begin
        @(negedge vif.clk);
        cycle++;
        nwl_log::cycle = cycle;
        step_drive();
        #(SETTLE_PS);
        step_sample();
      end
    endtask

    function void step_drive();
      nwl_beat_t bus;
      rst_prev  = rst_now;
      rst_now   = !(cycle >= reset_from && cycle < reset_until);
      vif.rst_n = rst_now;

      seg.fill(cycle);
      bus = seg.take(cycle);
      vif.seg_valid = bus.valid;
      vif.seg_start = bus.start;
      vif.seg_end = bus.last;
      vif.seg_empty = bus.empty;
      vif.seg_error = bus.error;
      vif.seg_port = bus.port;
      vif.seg_data = bus.data;
      if (rst_now) rx.beat(cycle, bus, apb.parse_en);

      mon.drive();
      sb.note_ready(cycle, mon.ready);
      apb.drive(rst_now, cycle);
      if (rst_now && apb.reset_access_now != null) cref.setup_in_reset(apb.reset_access_now);
      if (rst_now) cref.step(cycle, apb.setup_now, apb.access_now, apb.pin_now, rx.next_seq);
      else cref.reset();
    endfunction

    function void step_sample();
      // Outputs low from the second reset cycle, done high once out of reset.
      // In the first reset cycle the outputs still show their flops.
      // The APB response of a transfer set up in the reset cycle before is
      // left to the test that placed it there
      if (!rst_now && !rst_prev) begin
        if (vif.res_valid != 0 || (apb.reset_access_now == null && (vif.pready || vif.pslverr)) ||
            vif.irq || vif.commit_done)
          nwl_log::error($sformatf(
                         "outputs with i_rst_n low: res_valid %b pready %b pslverr %b irq %b done %b",
                         vif.res_valid,
                         vif.pready,
                         vif.pslverr,
                         vif.irq,
                         vif.commit_done
                         ));
      end
      if (rst_prev && !rst_now && vif.res_ready && vif.res_valid != 0)
        nwl_log::note($sformatf("results taken in the first reset cycle, valid %b", vif.res_valid));
      mon.sample(cycle, !rst_prev);
      apb.sample();

      // A transfer in the first reset cycle is lost with the counters
      if (!rst_now) begin
        results_out = 0;
        foreach (kind_out[k]) kind_out[k] = 0;
      end else if (rst_prev && mon.ready) begin
        for (int l = 0; l < 2; l++) begin
          if (vif.res_valid[l]) begin
            results_out++;
            kind_out[vif.res[l].exc.kind]++;
          end
        end
      end

      if (!rst_now) begin
        rx.reset();
        sb.reset();
        apb.parse_en = 0;
      end

      // Watchdog and cycle limit
      if (sb.live == 0) mon.idle_cycles = 0;
      if (!stopped && sb.live > 0 && mon.idle_cycles > watchdog_limit) begin
        nwl_log::error(
            $sformatf(
            "no result for %0d ready cycles with %0d packets outstanding", mon.idle_cycles, sb.live
            ));
        stopped = 1;
        report();
      end
      if (!stopped && cycle > cycle_limit) begin
        nwl_log::error($sformatf("cycle limit %0d reached", cycle_limit));
        stopped = 1;
        report();
      end
    endfunction

    function void reset_window(longint from_cycle, int length);
      reset_from  = from_cycle;
      reset_until = from_cycle + length;
      nwl_log::note($sformatf("i_rst_n low in cycles %0d to %0d", reset_from, reset_until - 1));
    endfunction

    task automatic sync();
      @(negedge vif.clk);
      #(TEST_PHASE_PS);
    endtask

    task automatic wait_cycles(int count);
      repeat (count) @(negedge vif.clk);
      #(TEST_PHASE_PS);
    endtask

    function void report();
      string text = "exceptions (kind:count):";
      for (int k = 0; k < 16; k++)
      if (sb.exc_count[k] != 0) text = {text, $sformatf(" %0d:%0d", k, sb.exc_count[k])};
      $display("%s", text);
      if (rx.starts_total > 1)
        $display(
            "start rate %0.3f packets per beat over %0d beats",
            real'(rx.starts_total - 1) / real'(rx.last_start_beat - rx.first_start_beat),
            rx.last_start_beat - rx.first_start_beat
        );
      $display("METRIC test=%s packets=%0d results=%0d lost=%0d lat_min=%0d lat_max=%0d",
               test_name, rx.starts_total, sb.results, sb.lost + sb.lost_reset, sb.latency_min,
               sb.latency_max);
      if (nwl_log::errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED: %0d errors", nwl_log::errors);
        $fatal(1, "test %s failed", test_name);
      end
    endfunction
  endclass

endpackage
