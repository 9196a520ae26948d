# =============================================================================
# sta.tcl : Slow-corner OpenSTA run on the synthesized netlist
# =============================================================================
# Environment: SYN_TOP, SYN_NETLIST (one or more), SYN_SDC, SYN_LIBS,
# SYN_THREADS, and optionally SYN_STEP (strap value of a stage run alone),
# SYN_MODEL (cell name of a stage timing model) and SYN_EXTRA (Tcl file of
# further reports). Clocks are ideal and the path lists end at register data
# pins and outputs. Nothing is buffered before placement, so the paths from
# the reset port, which reaches every flop, are also reported apart.

if {[info exists ::env(SYN_THREADS)]} {
  sta::set_thread_count $::env(SYN_THREADS)
}
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

# In nwl_top the step strap is driven by tie cells, so a stage timed alone
# holds it at the same constant.
if {[info exists ::env(SYN_STEP)]} {
  set step_bits [llength [get_ports i_step*]]
  for {set bit 0} {$bit < $step_bits} {incr bit} {
    set_case_analysis [expr {($::env(SYN_STEP) >> $bit) & 1}] \
      [get_ports "i_step\[$bit\]"]
  }
  puts "== step"
  puts "step $::env(SYN_STEP) bits $step_bits"
}

set models {}
if {[info exists ::env(SYN_MODEL)]} {
  set models [get_cells -quiet -filter "ref_name == $::env(SYN_MODEL)" *]
}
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

# Outputs are captured by the I/O clock of the SDC, a path group of its own,
# so the paths are sorted by slack across the groups.
puts "== paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -to $data_pins -sort_by_slack -digits 1

puts "== register paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] -digits 1

# =============================================================================
# Cells
# =============================================================================
# Counted over the linked hierarchy, so a module placed twelve times counts
# twelve times. The filters run inside OpenSTA, since a Tcl loop over every
# leaf of the whole design takes too long.
puts "== cells"
set flop_filter  "ref_name =~ *DFF*"
set macro_filter "ref_name =~ fake*"
set leaf_filter  "is_hierarchical == 0"

puts "cells [sta::network_leaf_instance_count]"
puts "flops [llength [get_cells -hierarchical -quiet -filter $flop_filter *]]"
set macro_refs {}
foreach macro [get_cells -hierarchical -quiet -filter $macro_filter *] {
  lappend macro_refs [get_property $macro ref_name]
}
foreach ref [lsort -unique $macro_refs] {
  puts "macro $ref [llength [lsearch -all -exact $macro_refs $ref]]"
}

# Top level alone and the modules placed in it. Timing model instances are
# leaf cells of the top level, so they are taken out of its count.
puts "top cells [expr {[llength [get_cells -quiet -filter $leaf_filter *]] - [llength $models]}]"
puts "top flops [llength [get_cells -quiet -filter $flop_filter *]]"
puts "top macros [llength [get_cells -quiet -filter $macro_filter *]]"
foreach instance [get_cells -quiet -filter "is_hierarchical == 1" *] {
  puts "instance [get_full_name $instance] [get_property $instance ref_name]"
}
foreach instance $models {
  puts "model [get_full_name $instance] [get_property $instance ref_name]"
}

if {[info exists ::env(SYN_EXTRA)]} {
  source $::env(SYN_EXTRA)
}
puts "== end"
