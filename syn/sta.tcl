# =============================================================================
# sta.tcl : Slow-corner OpenSTA run on the synthesized netlist
# =============================================================================
# Environment: SYN_TOP, SYN_NETLIST (one or more), SYN_SDC, SYN_LIBS. Clocks are ideal and
# the path lists end at register data pins and outputs. Nothing is buffered
# before placement, so the paths from the reset port, which reaches every
# flop, are also reported apart.

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

set data_pins [concat [all_registers -data_pins] [all_outputs]]
set reset_port [get_ports -quiet i_rst_n]

# =============================================================================
# Timing
# =============================================================================
puts "== slack all"
report_worst_slack -max -digits 1
report_tns -digits 1

# Paths from the reset port, reported apart until its buffer tree exists
puts "== slack without reset"
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
report_worst_slack -max -digits 1
report_tns -digits 1

puts "== paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -to $data_pins -digits 1

puts "== register paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] -digits 1

# =============================================================================
# Cells
# =============================================================================
puts "== cells"
set leaf_cells 0
set flops 0
set macros {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  incr leaf_cells
  set ref [get_property $cell ref_name]
  if {[string match fake* $ref]} {
    lappend macros $ref
  } elseif {[string match *DFF* $ref]} {
    incr flops
  }
}
puts "cells $leaf_cells"
puts "flops $flops"
foreach ref [lsort -unique $macros] {
  puts "macro $ref [llength [lsearch -all -exact $macros $ref]]"
}
puts "== end"
