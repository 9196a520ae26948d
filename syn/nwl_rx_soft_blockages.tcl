# =============================================================================
# nwl_rx_soft_blockages.tcl : Strip blockages of nwl_rx made soft
# =============================================================================
# Sourced after global placement. The detailed placer ignores a soft
# blockage, so the port and repeater buffers of the later steps can be
# placed in the strips above and below the window FIFO block. Hard
# blockages left such buffers unplaced in detailed placement, which stopped
# the flow.

set count 0
foreach blockage [[ord::get_db_block] getBlockages] {
  $blockage setSoft
  incr count
}
puts "nwl_rx_soft_blockages: $count blockages made soft"
