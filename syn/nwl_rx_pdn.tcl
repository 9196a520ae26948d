# =============================================================================
# nwl_rx_pdn.tcl : Power grid of nwl_rx around its two blocks
# =============================================================================
# The standard cell grid of the platform, cut around the blocks, with M9
# straps over the whole core. Each block obstructs M1 to M7 and has its
# supply pins on M8 straps (nwl_wfifo_pdn.tcl, nwl_rx_capture_pdn.tcl),
# which the M9 straps reach through the block's own grid. The default macro
# grids of the platform connect M4 pins of RAM macros and are left out,
# since pdngen stops with PDN-0006 on a block without them.

# =============================================================================
# Global connections
# =============================================================================
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# =============================================================================
# Standard cell grid
# =============================================================================
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M9}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M9} -width {0.32} -spacing {0.16} -pitch {10.8} -offset {2.7}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M9}

# =============================================================================
# Window FIFO and capture blocks
# =============================================================================
define_pdn_grid -name {block} -voltage_domains {CORE} -macro -cells {nwl_wfifo nwl_rx_capture}
add_pdn_connect -grid {block} -layers {M8 M9}
