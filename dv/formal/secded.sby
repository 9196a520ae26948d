# =============================================================================
# secded.sby : Single error correction and double error detection of a chunk
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL nwl_pkg.sv nwl_secded_enc.sv nwl_secded_dec.sv fv_nwl_secded.sv --top fv_nwl_secded
prep -top fv_nwl_secded

[files]
rtl/nwl_pkg.sv
rtl/nwl_secded_enc.sv
rtl/nwl_secded_dec.sv
dv/formal/fv_nwl_secded.sv
