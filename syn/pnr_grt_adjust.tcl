# =============================================================================
# pnr_grt_adjust.tcl : Global route capacity adjustment of one unit
# =============================================================================
# Sourced before global routing. The platform sets 0.25 in floorplan,
# so a run resumed from clock tree synthesis keeps the old one without this.

set_global_routing_layer_adjustment \
  $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) $::env(PNR_GRT_LAYER_ADJUSTMENT)
