# =============================================================================
# pnr_repair.tcl : Larger buffer cap for the flow's timing repair
# =============================================================================
# Sourced before clock tree synthesis and global route. The hold repair of a
# unit with a wide input bus and register file macros needs more buffers than
# the default cap of repair_timing (20 percent of the instances), and stops
# with RSZ-0060 otherwise. Every repair_timing call of the step gets the cap
# from PNR_BUFFER_PERCENT.

if {[info commands nwl_stock_repair_timing] eq ""} {
  rename repair_timing nwl_stock_repair_timing
  proc repair_timing {args} {
    nwl_stock_repair_timing -max_buffer_percent $::env(PNR_BUFFER_PERCENT) {*}$args
  }
}
