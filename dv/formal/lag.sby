# =============================================================================
# lag.sby : Stamp lag of counted starts
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --blackboxed-module nwl_wfifo --blackboxed-module nwl_ram_tp nwl_pkg.sv nwl_ram_tp.sv nwl_wfifo.sv nwl_rx_capture.sv nwl_rx.sv nwl_commit.sv fv_nwl_reset_first.sv fv_nwl_rx_commit.sv fv_nwl_lag.sv --top fv_nwl_lag
hierarchy -top fv_nwl_lag
cutpoint -blackbox
prep -top fv_nwl_lag
splitcells
opt_clean

[files]
rtl/nwl_pkg.sv
rtl/nwl_ram_tp.sv
rtl/nwl_wfifo.sv
rtl/nwl_rx_capture.sv
rtl/nwl_rx.sv
rtl/nwl_commit.sv
dv/formal/fv_nwl_reset_first.sv
dv/formal/fv_nwl_rx_commit.sv
dv/formal/fv_nwl_lag.sv
