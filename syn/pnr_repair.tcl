# =============================================================================
# pnr_repair.tcl : Larger buffer cap and repeated hold repair
# =============================================================================
# Sourced before clock tree synthesis and global route. The hold repair of a
# unit with a wide input bus and register file macros needs more buffers than
# the default cap of repair_timing (20 percent of the instances), and stops
# with RSZ-0060 otherwise. Every repair_timing call of the step gets the cap
# from PNR_BUFFER_PERCENT.
#
# The hold repair of repair_timing resets its buffer count whenever it takes
# a buffer back for costing setup slack, and it ends when a pass leaves the
# count lower than it began. It can therefore stop with violations left that
# it was still reducing. A unit that sets PNR_HOLD_REPAIR_ROUNDS above 1
# repeats the hold repair, with the same margins, up to that many times in
# all, for as long as the hold slack is below its margin and improves.

if {[info commands nwl_stock_repair_timing] eq ""} {
  rename repair_timing nwl_stock_repair_timing
  proc repair_timing {args} {
    nwl_stock_repair_timing -max_buffer_percent $::env(PNR_BUFFER_PERCENT) {*}$args
    nwl_repeat_hold_repair $args
  }
}

proc nwl_option_value {options name default} {
  set index [lsearch -exact $options $name]
  if {$index < 0} {
    return $default
  }
  return [lindex $options [expr {$index + 1}]]
}

# =============================================================================
# Repeated hold repair
# =============================================================================
proc nwl_repeat_hold_repair {options} {
  set rounds 1
  if {[info exists ::env(PNR_HOLD_REPAIR_ROUNDS)]} {
    set rounds $::env(PNR_HOLD_REPAIR_ROUNDS)
  }
  if {[lsearch -exact $options -recover_power] >= 0} {
    return
  }
  if {[lsearch -exact $options -setup] >= 0 && [lsearch -exact $options -hold] < 0} {
    return
  }
  set hold_margin  [nwl_option_value $options -hold_margin 0]
  set setup_margin [nwl_option_value $options -setup_margin 0]

  for {set round 2} {$round <= $rounds} {incr round} {
    set worst_before [worst_slack -min]
    set total_before [total_negative_slack -min]
    if {$worst_before >= $hold_margin} {
      break
    }
    puts [format "Hold repair round %d of %d, worst hold slack %.1f" \
      $round $rounds $worst_before]
    nwl_stock_repair_timing -hold \
      -setup_margin $setup_margin \
      -hold_margin $hold_margin \
      -max_buffer_percent $::env(PNR_BUFFER_PERCENT)
    if {[worst_slack -min] <= $worst_before
        && [total_negative_slack -min] <= $total_before} {
      break
    }
  }
}
