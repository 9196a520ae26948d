# =============================================================================
# sta_model.tcl : OpenSTA timing model of the stage netlist
# =============================================================================
# Environment: SYN_TOP, SYN_NETLIST, SYN_SDC, SYN_LIBS, SYN_MODEL (cell and
# library name) and SYN_MODEL_LIB (Liberty file written).

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

# The linked top gives the model's clock pin the ideal latency of the SDC, so
# the model is written without it. Written with it, every arc and check of
# the model is shifted by the latency.
unset_clock_latency [get_clocks i_clk]

# The strap stays free here. In nwl_top its pins are tied, so no path of the
# model starts there.
write_timing_model -library_name $::env(SYN_MODEL) -cell_name $::env(SYN_MODEL) \
  $::env(SYN_MODEL_LIB)
puts "model $::env(SYN_MODEL) written"
