# =============================================================================
# nwl_rx_capture_pins.tcl : Pin edges of the capture block
# =============================================================================
# nwl_rx places the capture block left of the window FIFO block at the same
# height, and each window data pin of the capture block takes the position
# of the FIFO write pin that it drives, read from the pin placement of the
# FIFO layout (NWL_WFIFO_PINS). A pin facing the left edge of the FIFO block
# lies on the right edge at the same height, so that the wire between them
# runs straight. A pin on the bottom or top edge of the FIFO block lies on
# the same edge at the same offset, so that those wires run in parallel
# around the gap. Window data bit d of a lane is entry bit d + 70 of the
# FIFO, after the stamp fields, which nwl_rx drives from its own flops.
# The segment data and the lane controls come in on the left edge.

set win_bits   1024
set entry_bits 1094
set stamp_bits 70

proc port_pins {ports} {
  set names {}
  foreach port $ports {
    foreach bterm [[ord::get_db_block] getBTerms] {
      set name [$bterm getName]
      if {$name eq $port || [string match "$port\\\[*" $name]} {
        lappend names $name
      }
    }
  }
  return $names
}

# =============================================================================
# Window data
# =============================================================================
set pin_file $::env(NWL_WFIFO_PINS)
if {![file readable $pin_file]} {
  error "nwl_rx_capture_pins: no pin placement of nwl_wfifo in $pin_file"
}

set block     [ord::get_db_block]
set dbu       [$block getDbUnitsPerMicron]
set die_right [expr {double([[$block getDieArea] xMax]) / $dbu}]
set die_top   [expr {double([[$block getDieArea] yMax]) / $dbu}]
set edge      ""
set placed    0
set handle    [open $pin_file]
while {[gets $handle line] >= 0} {
  if {[regexp {^#Edge: (\w+)} $line -> edge]} {
    continue
  }
  if {![regexp {^place_pin -pin_name i_wr_win\[(\d+)\] -layer (\w+) -location \{(\S+) (\S+)\}} \
          $line -> index layer x y]} {
    continue
  }
  set lane [expr {$index / $entry_bits}]
  set bit  [expr {$index % $entry_bits - $stamp_bits}]
  if {$bit < 0} {
    continue
  }
  switch $edge {
    LEFT    { set location [list $die_right $y] }
    BOTTOM  { set location [list $x 0] }
    TOP     { set location [list $x $die_top] }
    default { error "nwl_rx_capture_pins: write pin i_wr_win\[$index\] on the $edge edge" }
  }
  place_pin -pin_name "o_data\[[expr {$lane * $win_bits + $bit}]\]" -layer $layer \
    -location $location -force_to_die_boundary
  incr placed
}
close $handle

set expected [llength [port_pins {o_data}]]
if {$placed != $expected} {
  error "nwl_rx_capture_pins: placed $placed window data pins, expected $expected"
}
puts "nwl_rx_capture_pins: $placed window data pins at the nwl_wfifo write pins"

# =============================================================================
# Segment data and lane controls
# =============================================================================
set names [port_pins {i_clk i_rst_n i_seg_valid i_seg_data i_lane_valid i_lane_len i_lane_src
                      i_pend_use i_pend_load}]
set_io_pin_constraint -region left:* -pin_names $names
puts "nwl_rx_capture_pins: [llength $names] pins on the left edge"
