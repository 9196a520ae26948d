// =============================================================================
// nwl_tb_unit_pkg.sv : Shared helpers of the unit testbenches
// =============================================================================

package nwl_tb_unit_pkg;

  localparam int RANDOM_WORDS = 64;

  // Seed from +seed=, 1 when absent
  function automatic int plusarg_seed();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  // Count one error and print the first few
  function automatic void count_error(inout int errors, input int limit, input string line);
    errors++;
    if (errors <= limit) $display("%s", line);
  endfunction

  // Random words from $urandom, the first in the low bits, the rest zero
  function automatic logic [32*RANDOM_WORDS-1:0] random_words(input int count);
    logic [32*RANDOM_WORDS-1:0] bits;
    if (count > RANDOM_WORDS) begin
      $fatal(1, "random_words: %0d words asked, %0d at most", count, RANDOM_WORDS);
    end
    bits = '0;
    for (int word = 0; word < count; word++) bits[word*32+:32] = $urandom();
    return bits;
  endfunction

  // Trailing zero bits, counted one bit at a time from bit 0
  function automatic logic [31:0] count_trailing_zeros(input logic [31:0] value);
    for (int i = 0; i < 32; i++) begin
      if (value[i]) return 32'(i);
    end
    return 32'd32;
  endfunction

  // ALU operation of the step model, Programming Reference section 2.3
  function automatic logic [31:0] model_op(input int code, input logic [31:0] x,
                                           input logic [31:0] y);
    case (code)
      1:       return x + y;
      2:       return x - y;
      3:       return x & y;
      4:       return x | y;
      5:       return x ^ y;
      6:       return x << y[4:0];
      7:       return x >> y[4:0];
      8:       return (x == y) ? 32'd1 : 32'd0;
      9:       return (x != y) ? 32'd1 : 32'd0;
      10:      return (x < y) ? 32'd1 : 32'd0;
      11:      return (x >= y) ? 32'd1 : 32'd0;
      12:      return count_trailing_zeros(x | y);
      default: return x;
    endcase
  endfunction

  // Result line read by make unit
  task automatic verdict(input int errors, input string name);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%s failed", name);
    end
    $display("TEST PASSED");
    $finish;
  endtask

endpackage
