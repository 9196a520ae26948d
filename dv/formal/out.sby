# =============================================================================
# out.sby : Result merge order, loss and hold proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL nwl_pkg.sv fv_nwl_pkg.sv nwl_ram_tp.sv nwl_out.sv fv_nwl_reset_first.sv fv_nwl_track_held.sv fv_nwl_out.sv --top fv_nwl_out
cover: read_slang -D SYNTHESIS -D FORMAL -G FULL_COMPARE=0 nwl_pkg.sv fv_nwl_pkg.sv nwl_ram_tp.sv nwl_out.sv fv_nwl_reset_first.sv fv_nwl_track_held.sv fv_nwl_out.sv --top fv_nwl_out
prep -top fv_nwl_out

[files]
rtl/nwl_pkg.sv
dv/formal/fv_nwl_pkg.sv
rtl/nwl_ram_tp.sv
rtl/nwl_out.sv
dv/formal/fv_nwl_reset_first.sv
dv/formal/fv_nwl_track_held.sv
dv/formal/fv_nwl_out.sv
