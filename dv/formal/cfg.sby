# =============================================================================
# cfg.sby : In-flight count, epoch and drain flag proof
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
read_slang -D SYNTHESIS -D FORMAL nwl_pkg.sv nwl_check_crc.sv nwl_check.sv nwl_commit.sv nwl_cnt.sv nwl_cfg.sv \
  fv_nwl_reset_first.sv fv_nwl_cfg.sv --top fv_nwl_cfg
prep -top fv_nwl_cfg

[files]
rtl/nwl_pkg.sv
rtl/nwl_check_crc.sv
rtl/nwl_check.sv
rtl/nwl_commit.sv
rtl/nwl_cnt.sv
rtl/nwl_cfg.sv
dv/formal/fv_nwl_reset_first.sv
dv/formal/fv_nwl_cfg.sv
