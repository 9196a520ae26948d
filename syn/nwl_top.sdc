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

# =============================================================================
# Budgets inside a step
# =============================================================================
# The ports below connect inside nwl_step or nwl_stage, not at the block
# boundary. Most of them fail two 60% budgets when their unit is synthesized
# alone. They take their budget from the timing of the stage with its units
# kept, make synth-sta SYN_TOP=nwl_stage SYN_KEEP_HIER=1, worst of the
# twelve strap values and both engines. A is the latest arrival and R the earliest
# required time at the port, both from the clock edge at the flops. The
# boundary is split at t = A * 3125 / (3125 - (R - A)), which shares the
# slack of the worst path among its parts in proportion to their delay. An
# input takes t and an output 3125 - t, so the two sides of a boundary with
# the step logic add to one period.
#
# Four of these inputs are driven straight from nwl_loc or nwl_alu, which
# would otherwise keep the 60% output budget and could deliver as late as
# 1250 ps. The driving output takes 3125 - t of the input it drives, and
# its row gives that input's A and R, so the two sides add to one period.
# The minimum delay is the earliest arrival at an input, or the hold
# requirement at an output. o_select keeps the 10% minimum, which is
# stricter than its hold requirement of 339.9 ps in the stage.
#
# After the strided field and CTZ were added, the stage was measured again.
# Every maximum budget still lies between the new A and R of its boundary, so
# the maximum budgets and their source columns are kept. The hold requirement
# of three outputs rose (o_hit to 107.6 ps, o_touch_unavail of nwl_csum to
# 146.5 ps, o_result to 238.8 ps), so their minimum delays were lowered to it.
#
# The o_region boundary is split at the middle of its slack, t = (A + R) / 2,
# in place of the share above. o_region leaves straight from flops, and the
# share would leave nwl_loc alone a window of 222 ps between its hold and
# setup checks, narrower than the spread of its own clock tree between BC
# and WC, so no hold repair could meet both.
#
# Unit      Port             Max (ps)  Min (ps)  Source: A, R (ps)
set step_budgets {
  nwl_ucode i_cfg_bank         245.7      99.8   {118.0 1742.3}
  nwl_ucode i_cfg_en           469.6     118.2   {239.4 1771.4}
  nwl_ucode i_cfg_write        237.9      94.3   {108.7 1805.8}
  nwl_tcam  i_bank             213.4      90.8   {105.7 1682.9}
  nwl_tcam  i_key              763.2      90.3   {476.7 1649.9}
  nwl_tcam  o_action          1301.9      89.6   {1131.9 2316.7}
  nwl_tcam  o_hit             1276.4     107.6   {1094.1 2369.6}
  nwl_tcam  o_next_index       233.0      41.5   {1140.8 3033.1}
  nwl_csum  i_region           783.6      90.0   {123.7 1443.5}
  nwl_csum  i_size            1037.7     123.7   {534.7 2049.5}
  nwl_csum  o_pass            1367.6     141.0   {870.3 2447.7}
  nwl_csum  o_touch_unavail   1440.7     146.5   {805.4 2436.1}
  nwl_key   i_apply           2618.8     239.9   {1625.5 2810.8}
  nwl_key   i_key             1613.0      89.2   {100.6 3030.7}
  nwl_key   i_result           585.7      89.9   {103.3 2677.1}
  nwl_key   o_key              110.9      37.2   {1867.4 3056.3}
  nwl_loc   o_region          2341.4       8.5   {123.7 1443.5}
  nwl_alu   o_size            2087.3      81.9   {534.7 2049.5}
  nwl_alu   o_result          2539.3     238.8   {103.3 2677.1}
  nwl_alu   o_select          2361.8     312.5   {476.7 1649.9}
}

set design_name [current_design]
foreach {unit port max min source} $step_budgets {
  if {$unit ne $design_name} {
    continue
  }
  if {[string match "i_*" $port]} {
    set_input_delay -clock i_clk_io -max $max [get_ports $port]
    set_input_delay -clock i_clk_io -min $min [get_ports $port]
  } else {
    set_output_delay -clock i_clk_io -max $max [get_ports $port]
    set_output_delay -clock i_clk_io -min $min [get_ports $port]
  }
}
