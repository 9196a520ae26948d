# =============================================================================
# nwl_top.sdc : Clock and port timing, any nwl_ top module
# =============================================================================
# ASAP7 units are picoseconds. The APB port runs on i_clk.

set clock_port      i_clk
set clock_period    3125
set clock_insertion 500

# Port budget, fraction of the period taken outside the block
set input_max_share  0.60
set input_min_share  0.10
set output_max_share 0.60
set output_min_share 0.10

# =============================================================================
# Clocks
# =============================================================================
create_clock -name i_clk -period $clock_period [get_ports $clock_port]
create_clock -name i_clk_io -period $clock_period

# The port budget is counted from the clock at the flops outside the unit,
# which sit behind a clock tree of about the same insertion delay as the
# unit's own. The virtual clock carries that delay as source latency, which
# stays when the flow propagates every clock. i_clk carries the same delay as
# ideal latency until its own tree replaces it, so timing before clock tree
# synthesis is that of a budget from the ideal clock.
set_clock_latency -source $clock_insertion [get_clocks i_clk_io]
set_clock_latency $clock_insertion [get_clocks i_clk]

# =============================================================================
# Inputs and outputs
# =============================================================================
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock i_clk_io -max [expr {$clock_period * $input_max_share}] $data_inputs
set_input_delay -clock i_clk_io -min [expr {$clock_period * $input_min_share}] $data_inputs
set_output_delay -clock i_clk_io -max [expr {$clock_period * $output_max_share}] $data_outputs
set_output_delay -clock i_clk_io -min [expr {$clock_period * $output_min_share}] $data_outputs
