# =============================================================================
# pnr_clock_delay.tcl : Delay chain at the clock tree root
# =============================================================================
# Sourced before clock tree synthesis in place of pnr_repair.tcl, which it
# sources. The SDC gives i_clk an ideal latency of 500 ps before clock tree
# synthesis and counts every port budget from a virtual clock with the same
# latency. The tree of a small unit laid out alone reaches its flops after
# only 100 to 250 ps. PNR_CLOCK_DELAY_COUNT buffers of PNR_CLOCK_DELAY_CELL
# are therefore put between the clock input and the root buffer of the tree
# once it is built, so that its insertion delay is above 500 ps at WC and
# below it at BC. The flow's placement legalization and timing repair after
# clock tree synthesis then see the longer tree.

source $::env(NWL_ROOT)/syn/pnr_repair.tcl

set ::nwl_clock_port i_clk

if {[info commands nwl_stock_clock_tree_synthesis] eq ""} {
  rename clock_tree_synthesis nwl_stock_clock_tree_synthesis
  proc clock_tree_synthesis {args} {
    nwl_stock_clock_tree_synthesis {*}$args
    nwl_insert_clock_delay $::nwl_clock_port \
      $::env(PNR_CLOCK_DELAY_COUNT) $::env(PNR_CLOCK_DELAY_CELL)
  }
}

# =============================================================================
# Delay chain
# =============================================================================
# The chain is spread evenly from the clock pin to the loads of its net,
# which after clock tree synthesis is the root buffer. Each buffer is
# inserted right behind the pin, so the first one ends up next to the root.
proc nwl_insert_clock_delay {port_name count cell_name} {
  set block [ord::get_db_block]
  set dbu   [$block getDbUnitsPerMicron]
  set bterm [$block findBTerm $port_name]
  if {$bterm eq "NULL"} {
    error "pnr_clock_delay: no port $port_name"
  }
  set net [$bterm getNet]

  set box     [$bterm getBBox]
  set start_x [expr {([$box xMin] + [$box xMax]) / 2.0}]
  set start_y [expr {([$box yMin] + [$box yMax]) / 2.0}]

  set load_count 0
  set sum_x 0.0
  set sum_y 0.0
  foreach iterm [$net getITerms] {
    set location [[$iterm getInst] getLocation]
    set sum_x [expr {$sum_x + [lindex $location 0]}]
    set sum_y [expr {$sum_y + [lindex $location 1]}]
    incr load_count
  }
  if {$load_count == 0} {
    error "pnr_clock_delay: $port_name drives no cell"
  }
  set end_x [expr {$sum_x / $load_count}]
  set end_y [expr {$sum_y / $load_count}]

  for {set index 0} {$index < $count} {incr index} {
    set fraction [expr {double($count - $index) / ($count + 1)}]
    set x [expr {($start_x + ($end_x - $start_x) * $fraction) / $dbu}]
    set y [expr {($start_y + ($end_y - $start_y) * $fraction) / $dbu}]
    insert_buffer -buffer_cell $cell_name -net [$net getName] \
      -location [list $x $y] -buffer_name clock_delay_$index
  }
  puts [format "Clock delay: %d %s between %s and %d tree root loads" \
    $count $cell_name $port_name $load_count]
}
