# =============================================================================
# nwl_rx_pins.tcl : Pin edges of nwl_rx around the window FIFO block
# =============================================================================
# The bus and the control inputs come in on the left edge, next to the logic
# of nwl_rx. The windows leave on the right edge, facing the read data pins
# of the block, and the event and in-flight outputs leave on the left edge
# next to the flops that drive them.

set edge_ports {
  left  {i_seg_valid i_seg_start i_seg_end i_seg_empty i_seg_error i_seg_port
         i_seg_data i_epoch i_prog_ok i_clk i_rst_n o_inflight_inc o_inflight_dec
         o_evt o_next_seq}
  right {o_win_valid o_win}
}

foreach {edge ports} $edge_ports {
  set names {}
  foreach port $ports {
    foreach bterm [[ord::get_db_block] getBTerms] {
      set name [$bterm getName]
      if {$name eq $port || [string match "$port\\\[*" $name]} {
        lappend names $name
      }
    }
  }
  set_io_pin_constraint -region $edge:* -pin_names $names
  puts "nwl_rx_pins: [llength $names] pins on the $edge edge"
}
