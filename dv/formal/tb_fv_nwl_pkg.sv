// =============================================================================
// tb_fv_nwl_pkg.sv : Seed, reach floors and verdict of the harness benches
// =============================================================================

package tb_fv_nwl_pkg;

  int failures;

  // Seeds the random generator of the calling process from +seed, 1 by default
  function automatic void seed_random();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
  endfunction

  // Fails the run when a count that must be reached stayed below its floor
  function automatic void require(input string what, input longint count, input longint floor);
    if (count < floor) begin
      $display("TEST FAILED: %s reached %0d, below %0d", what, count, floor);
      failures++;
    end
  endfunction

  task automatic finish_run();
    if (failures != 0) begin
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  endtask

endpackage
