# =============================================================================
# nwl_rx_macros.tcl : Window FIFO macro grid of nwl_rx
# =============================================================================
# Column c of bank b of the window FIFO holds window bits 46c to 46c+45 of
# that bank. The four banks of one column share their write and read lanes,
# so they are stacked as one group. Two groups fill a macro column, and two
# columns stand back to back as a pair with the pins facing outward, into
# the channels of standard cells between the pairs. The grid is centred in
# the core, and the rest of the core is left to the placer.

set macro_master fakeregfile_32x46
set pair_count   6
set group_gap    10.0
set bank_count   4

# =============================================================================
# Geometry
# =============================================================================
set block       [ord::get_db_block]
set core        [$block getCoreArea]
set dbu         [$block getDbUnitsPerMicron]
set core_left   [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_width  [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

set master       [[ord::get_db] findMaster $macro_master]
set macro_width  [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

set pair_width    [expr {2 * $macro_width}]
set channel_width [expr {($core_width - $pair_count * $pair_width) / ($pair_count + 1)}]
set group_height  [expr {$bank_count * $macro_height}]
set grid_height   [expr {2 * $group_height + $group_gap}]
set grid_bottom   [expr {$core_bottom + ($core_height - $grid_height) / 2}]

# =============================================================================
# Placement
# =============================================================================
set placed 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne $macro_master} {
    continue
  }
  set name [$inst getName]
  # The database keeps the brackets of the names escaped
  if {![regexp {g_bank\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} $name -> bank column]} {
    error "nwl_rx_macros: no bank and column in $name"
  }

  # Slice 2c goes low and 2c+1 high in macro column c
  set macro_column [expr {$column / 2}]
  set group        [expr {$column % 2}]
  set pair         [expr {$macro_column / 2}]
  set side         [expr {$macro_column % 2}]

  set x [expr {$core_left + $channel_width * ($pair + 1) + $pair_width * $pair
               + $macro_width * $side}]
  set y [expr {$grid_bottom + $group * ($group_height + $group_gap)
               + $bank * $macro_height}]

  # The pins are on the left edge, so the right column of a pair is mirrored
  set orientation [expr {$side ? "MY" : "R0"}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  incr placed
}

if {$placed != $bank_count * $pair_count * 4} {
  error "nwl_rx_macros: placed $placed macros, expected [expr {$bank_count * $pair_count * 4}]"
}
puts "nwl_rx_macros: placed $placed macros, channel [format %.2f $channel_width] um"
