# =============================================================================
# disp.sby : Dispatch alternation proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL nwl_pkg.sv nwl_disp.sv fv_nwl_reset_first.sv fv_nwl_disp.sv --top fv_nwl_disp
prep -top fv_nwl_disp

[files]
rtl/nwl_pkg.sv
rtl/nwl_disp.sv
dv/formal/fv_nwl_reset_first.sv
dv/formal/fv_nwl_disp.sv
