// =============================================================================
// tb_nwl_csum.sv : Header checksum unit test against a word-by-word sum
// =============================================================================

module tb_nwl_csum;
  import nwl_pkg::*;
  import nwl_tb_unit_pkg::*;

  // ===========================================================================
  // Test plan
  // ===========================================================================
  // Region and availability in step cycle 4, size in cycle 8
  localparam int LATENCY = 4;
  localparam int MAX_SIZE = 80;
  localparam int RANDOM_CASES = 40000;
  localparam int REPORT_LIMIT = 20;
  localparam int BYTE_BITS = 8;

  localparam int LARGE_COUNT = 10;
  localparam logic [VALUE_BITS-1:0] LARGE_SIZES[LARGE_COUNT] = '{
      32'd127,
      32'd128,
      32'd129,
      32'd255,
      32'h0000_0100,
      32'h0000_0114,
      32'h0001_0014,
      32'h8000_0014,
      32'h8000_0040,
      32'hFFFF_FFFF
  };

  // ===========================================================================
  // Clock and device under test
  // ===========================================================================
  logic                    clk = 1'b0;
  logic [ REGION_BITS-1:0] region = '0;
  logic [REGION_BYTES-1:0] avail = '0;
  logic [  VALUE_BITS-1:0] size = '0;
  logic                    pass;
  logic                    touch;

  always #5 clk = ~clk;

  nwl_csum u_csum (
      .i_clk          (clk),
      .i_region       (region),
      .i_avail        (avail),
      .i_size         (size),
      .o_pass         (pass),
      .o_touch_unavail(touch)
  );

  // ===========================================================================
  // Reference, one 16-bit word at a time with end-around carry
  // ===========================================================================
  function automatic logic [7:0] region_byte(input logic [REGION_BITS-1:0] bytes, input int index);
    return bytes[index*BYTE_BITS+:BYTE_BITS];
  endfunction

  function automatic logic [15:0] ones_sum(input logic [REGION_BITS-1:0] bytes, input int count);
    logic [16:0] sum;
    logic [15:0] word;
    sum = '0;
    for (int i = 0; i < count; i += 2) begin
      word = {region_byte(bytes, i), (i + 1 < count) ? region_byte(bytes, i + 1) : 8'h00};
      sum  = {1'b0, sum[15:0]} + {1'b0, word};
      sum  = {1'b0, sum[15:0]} + 17'(sum[16]);
    end
    return sum[15:0];
  endfunction

  function automatic bit ref_pass(input logic [REGION_BITS-1:0] bytes,
                                  input logic [VALUE_BITS-1:0] range_size);
    if (range_size > VALUE_BITS'(REGION_BYTES)) begin
      return 1'b0;
    end
    return ones_sum(bytes, int'(range_size)) == 16'hFFFF;
  endfunction

  function automatic bit ref_touch(input int avail_count, input logic [VALUE_BITS-1:0] range_size);
    for (longint j = 0; (j < longint'(range_size)) && (j < REGION_BYTES); j++) begin
      if (j >= avail_count) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Region builders
  // ===========================================================================
  function automatic logic [REGION_BITS-1:0] random_bytes(input int style);
    logic [REGION_BITS-1:0] bytes;
    for (int j = 0; j < REGION_BYTES; j++) begin
      case (style)
        0: bytes[j*BYTE_BITS+:BYTE_BITS] = 8'($urandom);
        1: bytes[j*BYTE_BITS+:BYTE_BITS] = ($urandom_range(0, 3) == 0) ? 8'($urandom) : 8'h00;
        2: bytes[j*BYTE_BITS+:BYTE_BITS] = ($urandom_range(0, 3) == 0) ? 8'($urandom) : 8'hFF;
        default: bytes[j*BYTE_BITS+:BYTE_BITS] = ($urandom_range(0, 1) == 0) ? 8'h00 : 8'hFF;
      endcase
    end
    return bytes;
  endfunction

  // Unavailable bytes read as zero, as nwl_loc delivers them
  function automatic logic [REGION_BITS-1:0] clear_unavailable(input logic [REGION_BITS-1:0] bytes,
                                                               input int avail_count);
    for (int j = avail_count; j < REGION_BYTES; j++) begin
      bytes[j*BYTE_BITS+:BYTE_BITS] = 8'h00;
    end
    return bytes;
  endfunction

  // Sets one whole word inside bytes 0 to range_size - 1, preferring an
  // available one, so that the sum over the range is 0xFFFF
  function automatic logic [REGION_BITS-1:0] force_pass(
      input logic [REGION_BITS-1:0] bytes, input int range_size, input int avail_count);
    int          words;
    int          limit;
    int          slot;
    logic [15:0] rest;
    words = range_size / 2;
    if ((range_size > REGION_BYTES) || (words == 0)) begin
      return bytes;
    end
    limit = ((avail_count / 2) < words) ? (avail_count / 2) : words;
    if (limit == 0) begin
      limit = words;
    end
    slot = $urandom_range(0, limit - 1);
    bytes[(2*slot)*BYTE_BITS+:BYTE_BITS] = 8'h00;
    bytes[(2*slot+1)*BYTE_BITS+:BYTE_BITS] = 8'h00;
    rest = ones_sum(bytes, range_size);
    bytes[(2*slot)*BYTE_BITS+:BYTE_BITS] = ~rest[15:8];
    bytes[(2*slot+1)*BYTE_BITS+:BYTE_BITS] = ~rest[7:0];
    return bytes;
  endfunction

  function automatic logic [REGION_BITS-1:0] hex_bytes(input string text);
    logic [REGION_BITS-1:0] bytes;
    logic [7:0] value;
    bytes = '0;
    for (int i = 0; (i < text.len() / 2) && (i < REGION_BYTES); i++) begin
      void'($sscanf(text.substr(2 * i, 2 * i + 1), "%h", value));
      bytes[i*BYTE_BITS+:BYTE_BITS] = value;
    end
    return bytes;
  endfunction

  function automatic logic [REGION_BYTES-1:0] avail_mask(input int avail_count);
    logic [REGION_BYTES-1:0] mask;
    for (int j = 0; j < REGION_BYTES; j++) begin
      mask[j] = j < avail_count;
    end
    return mask;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================
  typedef struct {
    logic [REGION_BITS-1:0] bytes;
    int                     avail_count;
    logic [VALUE_BITS-1:0]  size;
    string                  name;
  } case_t;

  case_t cases[$];

  task automatic add_case(input logic [REGION_BITS-1:0] bytes, input int avail_count,
                          input logic [VALUE_BITS-1:0] range_size, input string name);
    case_t item;
    item.bytes       = bytes;
    item.avail_count = avail_count;
    item.size        = range_size;
    item.name        = name;
    cases.push_back(item);
  endtask

  // Every size from 0 to MAX_SIZE and the large sizes on one region
  task automatic add_all_sizes(input logic [REGION_BITS-1:0] bytes, input int avail_count,
                               input string name);
    for (int n = 0; n <= MAX_SIZE; n++) begin
      add_case(bytes, avail_count, VALUE_BITS'(n), name);
    end
    for (int n = 0; n < LARGE_COUNT; n++) begin
      add_case(bytes, avail_count, LARGE_SIZES[n], name);
    end
  endtask

  task automatic add_directed();
    logic [REGION_BITS-1:0] bytes;

    add_all_sizes('0, REGION_BYTES, "all zero");
    add_all_sizes('1, REGION_BYTES, "all 0xff");

    bytes = hex_bytes("ffff");
    add_all_sizes(bytes, REGION_BYTES, "0xffff then zero");

    // Words 0xff00 and 0x00ff, size 3 is 0xff00 alone
    bytes = hex_bytes("ff0000ff");
    add_all_sizes(bytes, REGION_BYTES, "split 0xffff");

    // Size 3 pads with zero, not with byte 3
    bytes = hex_bytes("00ffff12");
    add_all_sizes(bytes, REGION_BYTES, "odd pad");

    // End-around carry: 0x8000 + 0x8000 folds to 0x0001
    bytes = hex_bytes("800080007ffe");
    add_all_sizes(bytes, REGION_BYTES, "carry fold");
    bytes = hex_bytes("80008000fffe");
    add_all_sizes(bytes, REGION_BYTES, "carry fold pass");

    // IPv4 header with a correct checksum, in a 64-byte region
    bytes = hex_bytes("450000734000400040110000c0a80001c0a800c7");
    bytes[10*BYTE_BITS+:BYTE_BITS] = 8'hB8;
    bytes[11*BYTE_BITS+:BYTE_BITS] = 8'h61;
    add_all_sizes(bytes, REGION_BYTES, "ipv4 header");
    add_all_sizes(clear_unavailable(bytes, 19), 19, "ipv4 header cut at 19");
    add_all_sizes(clear_unavailable(bytes, 20), 20, "ipv4 header cut at 20");

    // Largest lane sums
    for (int j = 0; j < REGION_BYTES; j++) begin
      bytes[j*BYTE_BITS+:BYTE_BITS] = (j % 2 == 0) ? 8'hFF : 8'h00;
    end
    add_all_sizes(bytes, REGION_BYTES, "high lanes 0xff");
    for (int j = 0; j < REGION_BYTES; j++) begin
      bytes[j*BYTE_BITS+:BYTE_BITS] = (j % 2 == 0) ? 8'h00 : 8'hFF;
    end
    add_all_sizes(bytes, REGION_BYTES, "low lanes 0xff");
    add_all_sizes(force_pass('1, REGION_BYTES, REGION_BYTES), REGION_BYTES, "full pass near max");
  endtask

  // Availability cut at every byte, against every size
  task automatic add_sweep();
    for (int avail_count = 0; avail_count <= REGION_BYTES; avail_count++) begin
      for (int n = 0; n <= MAX_SIZE; n++) begin
        logic [REGION_BITS-1:0] bytes;
        bytes = clear_unavailable(random_bytes($urandom_range(0, 3)), avail_count);
        if ($urandom_range(0, 1) == 0) begin
          bytes = force_pass(bytes, n, avail_count);
        end
        add_case(bytes, avail_count, VALUE_BITS'(n), $sformatf("sweep %0d %0d", avail_count, n));
      end
    end
  endtask

  task automatic add_random();
    for (int n = 0; n < RANDOM_CASES; n++) begin
      logic [REGION_BITS-1:0] bytes;
      logic [ VALUE_BITS-1:0] range_size;
      int                     avail_count;
      int                     pick;
      avail_count = ($urandom_range(0, 1) == 0) ? REGION_BYTES : $urandom_range(0, REGION_BYTES);
      pick = $urandom_range(0, 15);
      if (pick == 0) begin
        range_size = LARGE_SIZES[$urandom_range(0, LARGE_COUNT-1)];
      end else if (pick == 1) begin
        range_size = $urandom;
      end else begin
        range_size = VALUE_BITS'($urandom_range(0, MAX_SIZE));
      end
      bytes = random_bytes($urandom_range(0, 3));
      // A quarter keep data in unavailable bytes, which the sum still covers
      if ($urandom_range(0, 3) != 0) begin
        bytes = clear_unavailable(bytes, avail_count);
      end
      if ($urandom_range(0, 1) == 0) begin
        bytes = force_pass(bytes, int'(range_size[7:0]), avail_count);
      end
      add_case(bytes, avail_count, range_size, $sformatf("random %0d", n));
    end
  endtask

  // ===========================================================================
  // Drive and check, one case a cycle
  // ===========================================================================
  int errors = 0;
  int checks = 0;
  int pass_count = 0;
  int touch_count = 0;
  int pass_seen[MAX_SIZE+1];
  int fail_seen[MAX_SIZE+1];

  function automatic void fail(input string msg);
    count_error(errors, REPORT_LIMIT, $sformatf("ERROR: %s", msg));
  endfunction

  task automatic run_cases();
    for (int t = 0; t < cases.size() + LATENCY; t++) begin
      @(posedge clk);
      #1;
      if (t < cases.size()) begin
        region = cases[t].bytes;
        avail  = avail_mask(cases[t].avail_count);
      end else begin
        region = random_bytes(0);
        avail  = avail_mask($urandom_range(0, REGION_BYTES));
      end
      if (t >= LATENCY) begin
        size = cases[t-LATENCY].size;
      end else begin
        size = $urandom;
      end
      @(negedge clk);
      if (t >= LATENCY) begin
        case_t item;
        bit    expect_pass;
        bit    expect_touch;
        item         = cases[t-LATENCY];
        expect_pass  = ref_pass(item.bytes, item.size);
        expect_touch = ref_touch(item.avail_count, item.size);
        checks++;
        if ((pass !== expect_pass) || (touch !== expect_touch)) begin
          fail($sformatf(
               "%s: avail %0d size %0d: pass %b touch %b, expected %b %b (sum %h)",
               item.name,
               item.avail_count,
               item.size,
               pass,
               touch,
               expect_pass,
               expect_touch,
               ones_sum(
                   item.bytes, (item.size > REGION_BYTES) ? REGION_BYTES : int'(item.size)
               )
               ));
        end
        pass_count += int'(expect_pass);
        touch_count += int'(expect_touch);
        if (item.size <= MAX_SIZE) begin
          if (expect_pass) begin
            pass_seen[item.size]++;
          end else begin
            fail_seen[item.size]++;
          end
        end
      end
    end
  endtask

  // Every size that can pass must have passed, and every size failed
  function automatic void check_coverage();
    for (int n = 0; n <= MAX_SIZE; n++) begin
      bit can_pass;
      can_pass = (n >= 2) && (n <= REGION_BYTES);
      if (can_pass && (pass_seen[n] == 0)) begin
        fail($sformatf("size %0d never passed", n));
      end
      if (!can_pass && (pass_seen[n] != 0)) begin
        fail($sformatf("size %0d passed %0d times", n, pass_seen[n]));
      end
      if (fail_seen[n] == 0) begin
        fail($sformatf("size %0d never failed", n));
      end
    end
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int seed;
    seed = plusarg_seed();
    void'($urandom(seed));

    add_directed();
    add_sweep();
    add_random();
    run_cases();
    check_coverage();

    $display("cases %0d: %0d pass, %0d touch an unavailable byte", checks, pass_count, touch_count);
    $display("checks %0d, errors %0d", checks, errors);
    verdict(errors, "tb_nwl_csum");
  end

endmodule
