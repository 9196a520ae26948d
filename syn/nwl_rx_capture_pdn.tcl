# =============================================================================
# nwl_rx_capture_pdn.tcl : Power grid of the capture block
# =============================================================================
# The standard cell grid of the platform with M8 straps on top as the
# block's supply pins, as in the window FIFO block (nwl_wfifo_pdn.tcl). The
# block routes its signals up to M7, which its abstract obstructs, and
# nwl_rx connects its M9 straps to the M8 straps over the block.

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
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M8}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M8} -width {0.32} -spacing {0.16} -pitch {10.8} -offset {2.7}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5} -ongrid {M3 M4}
add_pdn_connect -grid {top} -layers {M5 M6}
# M6 and M8 both run across, so the straps are reached from M5. The stacks
# keep the one row of cuts of the window FIFO block.
add_pdn_connect -grid {top} -layers {M5 M8} -max_rows 1 -ongrid {M6}
