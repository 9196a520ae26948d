# =============================================================================
# nwl_rx_macros.tcl : Window FIFO block placement in nwl_rx
# =============================================================================
# The block's read data pins are on its right edge, so the block sits next to
# the right edge of the core, where the window outputs of nwl_rx are placed,
# and is centred in height. The cells of nwl_rx are placed left of the block,
# and the strips above and below the block carry the wires to its top and
# bottom write data pins. When the cells filled those strips as well, the
# data bus had to be spread around three sides of the block, and global
# routing overflowed where the strips meet.
#
# The block's pins lie on its own routing tracks, so its origin is kept on a
# multiple of every track pitch and the site grid (8.64 um in ASAP7). The
# pins then fall on the tracks of nwl_rx.

set block_master nwl_wfifo
set block_grid   8.64
set right_gap    12.0
set block_halo   2.0

# =============================================================================
# Geometry
# =============================================================================
set block       [ord::get_db_block]
set core        [$block getCoreArea]
set dbu         [$block getDbUnitsPerMicron]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_right  [expr {double([$core xMax]) / $dbu}]
set core_top    [expr {double([$core yMax]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

set master       [[ord::get_db] findMaster $block_master]
set macro_width  [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

set x [expr {floor(($core_right - $right_gap - $macro_width) / $block_grid) * $block_grid}]
set y [expr {round(($core_bottom + ($core_height - $macro_height) / 2) / $block_grid)
             * $block_grid}]

# =============================================================================
# Placement
# =============================================================================
set placed 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne $block_master} {
    continue
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  incr placed
}

if {$placed != 1} {
  error "nwl_rx_macros: placed $placed $block_master blocks, expected 1"
}

# =============================================================================
# Blockages over the strips
# =============================================================================
# Global placement keeps out of the strips above and below the block. The
# blockages are made soft after it (nwl_rx_soft_blockages.tcl), so that the
# buffers that later steps add on the long wires to the block's top and
# bottom pins can be placed there. The strip right of the block stays open
# for the port buffers of the window outputs.
set strip_left  [expr {$x - $block_halo}]
set strip_right [expr {$x + $macro_width + $block_halo}]
set strips [list \
  [list $strip_left $core_bottom $strip_right $y] \
  [list $strip_left [expr {$y + $macro_height}] $strip_right $core_top]]
foreach strip $strips {
  odb::dbBlockage_create $block {*}[lmap value $strip {expr {round($value * $dbu)}}]
}

puts [format "nwl_rx_macros: %s at %.2f um, %.2f um, strips blocked from %.2f um to %.2f um" \
        $block_master $x $y $strip_left $strip_right]
