# =============================================================================
# access.sby : Table access only to banks out of use
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --blackboxed-module nwl_loc --blackboxed-module nwl_ext --blackboxed-module nwl_csum --blackboxed-module nwl_key --blackboxed-module nwl_alu --blackboxed-module nwl_ram_sp --blackboxed-module nwl_secded_enc --blackboxed-module nwl_secded_dec --blackboxed-module nwl_tcam --blackboxed-module nwl_check_crc nwl_pkg.sv nwl_ram_sp.sv nwl_secded_enc.sv nwl_secded_dec.sv nwl_ucode.sv nwl_tcam.sv nwl_loc.sv nwl_ext.sv nwl_csum.sv nwl_key.sv nwl_alu.sv nwl_step.sv nwl_stage.sv nwl_commit.sv nwl_check_crc.sv nwl_check.sv nwl_cnt.sv nwl_cfg.sv fv_nwl_reset_first.sv fv_nwl_access.sv --top fv_nwl_access
hierarchy -top fv_nwl_access
cutpoint -blackbox
prep -top fv_nwl_access
splitcells
opt_clean

[files]
rtl/nwl_pkg.sv
rtl/nwl_ram_sp.sv
rtl/nwl_secded_enc.sv
rtl/nwl_secded_dec.sv
rtl/nwl_ucode.sv
rtl/nwl_tcam.sv
rtl/nwl_loc.sv
rtl/nwl_ext.sv
rtl/nwl_csum.sv
rtl/nwl_key.sv
rtl/nwl_alu.sv
rtl/nwl_step.sv
rtl/nwl_stage.sv
rtl/nwl_commit.sv
rtl/nwl_check_crc.sv
rtl/nwl_check.sv
rtl/nwl_cnt.sv
rtl/nwl_cfg.sv
dv/formal/fv_nwl_reset_first.sv
dv/formal/fv_nwl_access.sv
