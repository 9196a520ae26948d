# =============================================================================
# front.sby : In-flight count proof up to dispatch
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL nwl_pkg.sv nwl_ram_tp.sv nwl_wfifo.sv nwl_rx.sv nwl_commit.sv fv_nwl_front.sv --top fv_nwl_front
prep -top fv_nwl_front
splitcells
opt_clean

[files]
rtl/nwl_pkg.sv
rtl/nwl_ram_tp.sv
rtl/nwl_wfifo.sv
rtl/nwl_rx.sv
rtl/nwl_commit.sv
dv/formal/fv_nwl_front.sv
