# =============================================================================
# nwl_rx_blackbox.tcl : Parameters off the block black boxes
# =============================================================================
# The black boxes keep the local parameters of nwl_wfifo and nwl_rx_capture,
# which the netlist reader of OpenROAD refuses on an instance. The laid-out
# blocks have none, so every parameter is taken off the instances.

foreach box {nwl_wfifo nwl_rx_capture} {
  set cell_text [tee -q -s result.string dump t:$box]
  if {![regexp "cell \\\\$box " $cell_text]} {
    error "nwl_rx_blackbox: no $box instance"
  }

  set names {}
  foreach {line name} [regexp -all -inline {parameter (?:signed )?(?:real )?\\(\S+)} $cell_text] {
    lappend names $name
  }
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$box
  }
  puts "nwl_rx_blackbox: [llength [lsort -unique $names]] parameters taken off $box"
}
