# =============================================================================
# cfg.sby : In-flight count bookkeeping proof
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
read_slang -D SYNTHESIS -D FORMAL nwl_pkg.sv nwl_cfg.sv fv_nwl_cfg.sv --top fv_nwl_cfg
prep -top fv_nwl_cfg

[files]
rtl/nwl_pkg.sv
rtl/nwl_cfg.sv
dv/formal/fv_nwl_cfg.sv
