# =============================================================================
# stamp.sby : Sequence numbering and epoch stamp proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --blackboxed-module nwl_wfifo --blackboxed-module nwl_ram_tp nwl_pkg.sv fv_nwl_pkg.sv nwl_ram_tp.sv nwl_wfifo.sv nwl_rx_capture.sv nwl_rx.sv fv_nwl_reset_first.sv fv_nwl_track_held.sv fv_nwl_numbering.sv fv_nwl_stamp.sv --top fv_nwl_stamp
hierarchy -top fv_nwl_stamp
cutpoint -blackbox
prep -top fv_nwl_stamp

[files]
rtl/nwl_pkg.sv
dv/formal/fv_nwl_pkg.sv
rtl/nwl_ram_tp.sv
rtl/nwl_wfifo.sv
rtl/nwl_rx_capture.sv
rtl/nwl_rx.sv
dv/formal/fv_nwl_reset_first.sv
dv/formal/fv_nwl_track_held.sv
dv/formal/fv_nwl_numbering.sv
dv/formal/fv_nwl_stamp.sv
