# =============================================================================
# nwl_rx_pins.tcl : Pin edges of nwl_rx around its two blocks
# =============================================================================
# The bus and the control inputs come in on the left edge, next to the
# segment data pins of the capture block and the decode logic. The windows
# leave on the right edge, facing the read data pins of the window FIFO
# block, and so do the event and in-flight decrement outputs, which add the
# drop report of that block. The in-flight increments and the next number
# leave on the left edge next to the flops that drive them.
# With the event and decrement outputs on the left edge, 300 um from the
# drop report pins, o_inflight_dec missed setup by 82.9 ps after global
# route around both blocks.

set edge_ports {
  left  {i_seg_valid i_seg_start i_seg_end i_seg_empty i_seg_error i_seg_port
         i_seg_data i_epoch i_prog_ok i_clk i_rst_n o_inflight_inc o_next_seq}
  right {o_win_valid o_win o_evt o_inflight_dec}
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
