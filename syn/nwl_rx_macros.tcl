# =============================================================================
# nwl_rx_macros.tcl : Block placement in nwl_rx
# =============================================================================
# The read data pins of the window FIFO block are on its right edge, so the
# block sits next to the right edge of the core, where the window outputs of
# nwl_rx are placed, and is centred in height. The capture block sits left
# of it at the same height, since its window data pins take the heights and
# offsets of the FIFO write pins (nwl_rx_capture_pins.tcl). The cells of
# nwl_rx are placed left of the FIFO block, and the gap between the blocks
# and the strips above and below the FIFO block carry the wires to its
# write pins. When the cells filled those strips as well, in the flat
# layout, the data bus had to be spread around three sides of the block,
# and global routing overflowed where the strips meet.
#
# The pins of a block lie on its own routing tracks, so its origin is kept
# on a multiple of every track pitch and the site grid (8.64 um in ASAP7).
# The pins then fall on the tracks of nwl_rx.

set fifo_master    nwl_wfifo
set capture_master nwl_rx_capture
set block_grid     8.64
set right_gap      12.0
set block_gap      20.0
set block_halo     2.0

# =============================================================================
# Geometry
# =============================================================================
set block       [ord::get_db_block]
set core        [$block getCoreArea]
set dbu         [$block getDbUnitsPerMicron]
set core_left   [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_right  [expr {double([$core xMax]) / $dbu}]
set core_top    [expr {double([$core yMax]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

foreach name [list $fifo_master $capture_master] {
  set master [[ord::get_db] findMaster $name]
  if {$master eq "NULL"} {
    error "nwl_rx_macros: no master $name"
  }
  set width($name)  [expr {double([$master getWidth]) / $dbu}]
  set height($name) [expr {double([$master getHeight]) / $dbu}]
}
if {$height($fifo_master) != $height($capture_master)} {
  error "nwl_rx_macros: the blocks differ in height, so their pins do not line up"
}
set macro_height $height($fifo_master)

set fifo_x [expr {floor(($core_right - $right_gap - $width($fifo_master)) / $block_grid)
                  * $block_grid}]
set capture_x [expr {floor(($fifo_x - $block_gap - $width($capture_master)) / $block_grid)
                     * $block_grid}]
set y [expr {round(($core_bottom + ($core_height - $macro_height) / 2) / $block_grid)
             * $block_grid}]
if {$capture_x < $core_left} {
  error "nwl_rx_macros: no room for $capture_master left of $fifo_master"
}

# =============================================================================
# Placement
# =============================================================================
foreach {name x} [list $fifo_master $fifo_x $capture_master $capture_x] {
  set placed 0
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getName] ne $name} {
      continue
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    incr placed
  }
  if {$placed != 1} {
    error "nwl_rx_macros: placed $placed $name blocks, expected 1"
  }
}

# =============================================================================
# Blockages over the strips
# =============================================================================
# Global placement keeps out of the gap between the blocks and of the strips
# above and below the FIFO block. The blockages are made soft after it
# (nwl_rx_soft_blockages.tcl), so that the buffers that later steps add on
# the long wires to the block pins can be placed there. The strip right of
# the FIFO block stays open for the port buffers of the window outputs.
set strip_left  [expr {$capture_x + $width($capture_master) - $block_halo}]
set strip_right [expr {$fifo_x + $width($fifo_master) + $block_halo}]
set strips [list \
  [list $strip_left $core_bottom $strip_right $core_top]]
foreach strip $strips {
  odb::dbBlockage_create $block {*}[lmap value $strip {expr {round($value * $dbu)}}]
}

puts [format "nwl_rx_macros: %s at %.2f um and %s at %.2f um, %.2f um up, strips blocked from %.2f um to %.2f um" \
        $capture_master $capture_x $fifo_master $fifo_x $y $strip_left $strip_right]
