# =============================================================================
# sta_boundary.tcl : Worst paths across the stage boundaries
# =============================================================================
# Sourced by sta.tcl in the linked run of nwl_top. Stages 0, 1 and 11 are
# netlists and the others timing models, so the list holds boundaries of
# both kinds. A hierarchical pin stands for its whole net, which can also
# carry paths that stay in the top level, so every group also names the
# stage as start or end.

proc stage_cells {index} {
  set instance [get_cells "g_stage\\\[$index\\\].u_stage"]
  if {[get_property $instance is_hierarchical]} {
    return [get_cells "g_stage\\\[$index\\\].u_stage/*"]
  }
  return $instance
}

puts "== boundary"
foreach {label direction index ports} {
  dispatch_to_stage0   in  0  i_ctx*
  stage0_to_stage1     in  1  i_ctx*
  stage1_to_stage2     in  2  i_ctx*
  stage5_to_stage6     in  6  i_ctx*
  stage10_to_stage11   in  11 i_ctx*
  stage11_to_out       out 11 o_ctx*
  cfg_to_stage1_req    in  1  i_tbl_req*
  stage1_to_cfg_rdata  out 1  o_tbl_rdata*
  cfg_to_stage6_req    in  6  i_tbl_req*
  stage6_to_cfg_rdata  out 6  o_tbl_rdata*
} {
  set through [get_pins -quiet "g_stage\\\[$index\\\].u_stage/$ports"]
  set cells [stage_cells $index]
  if {$direction eq "in"} {
    set ends [list -through $through -to $cells]
  } else {
    set ends [list -from $cells -through $through]
  }
  set path [lindex [find_timing_paths -path_delay max {*}$ends -group_path_count 1] 0]
  if {[llength $through] == 0 || $path eq ""} {
    puts "boundary $label none"
    continue
  }
  puts [format "boundary %s %.1f %s %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
