# =============================================================================
# wfifo.sby : Window FIFO order, loss and gap carry proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL nwl_pkg.sv fv_nwl_pkg.sv nwl_ram_tp.sv nwl_wfifo.sv fv_nwl_reset_first.sv fv_nwl_wfifo_ref.sv fv_nwl_track_held.sv fv_nwl_wfifo.sv --top fv_nwl_wfifo
prep -top fv_nwl_wfifo

[files]
rtl/nwl_pkg.sv
dv/formal/fv_nwl_pkg.sv
rtl/nwl_ram_tp.sv
rtl/nwl_wfifo.sv
dv/formal/fv_nwl_reset_first.sv
dv/formal/fv_nwl_wfifo_ref.sv
dv/formal/fv_nwl_track_held.sv
dv/formal/fv_nwl_wfifo.sv
