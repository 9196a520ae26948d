# =============================================================================
# join.sby : Order and numbering from receive to the result port, by link
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL nwl_pkg.sv fv_nwl_pkg.sv fv_nwl_reset_first.sv fv_nwl_wfifo_ref.sv fv_nwl_numbering.sv fv_nwl_join.sv --top fv_nwl_join
prep -top fv_nwl_join

[files]
rtl/nwl_pkg.sv
dv/formal/fv_nwl_pkg.sv
dv/formal/fv_nwl_reset_first.sv
dv/formal/fv_nwl_wfifo_ref.sv
dv/formal/fv_nwl_numbering.sv
dv/formal/fv_nwl_join.sv
