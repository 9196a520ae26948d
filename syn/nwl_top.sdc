# =============================================================================
# nwl_top.sdc : Clock and port timing, any nwl_ top module
# =============================================================================
# ASAP7 units are picoseconds. The APB port runs on i_clk.

set clock_port   i_clk
set clock_period 3125

# Port budget, fraction of the period taken outside the block
set input_max_share  0.60
set input_min_share  0.10
set output_max_share 0.60
set output_min_share 0.10

# =============================================================================
# Clock
# =============================================================================
create_clock -name i_clk -period $clock_period [get_ports $clock_port]

# =============================================================================
# Inputs and outputs
# =============================================================================
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock i_clk -max [expr {$clock_period * $input_max_share}] $data_inputs
set_input_delay -clock i_clk -min [expr {$clock_period * $input_min_share}] $data_inputs
set_output_delay -clock i_clk -max [expr {$clock_period * $output_max_share}] $data_outputs
set_output_delay -clock i_clk -min [expr {$clock_period * $output_min_share}] $data_outputs
