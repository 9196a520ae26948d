// =============================================================================
// nwl_tb_commit_pkg.sv : Table replacement tests
// =============================================================================

package nwl_tb_commit_pkg;
  import nwl_pkg::*;
  import nwl_tb_pkg::*;
  import nwl_tb_test_pkg::*;

  class nwl_commit_test extends nwl_test;

    function new(virtual nwl_tb_if vif);
      super.new(vif);
    endfunction

    virtual task run_extra(output bit found);
      found = 0;
    endtask

  endclass

endpackage
