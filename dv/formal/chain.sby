# =============================================================================
# chain.sby : Order and epoch proof through dispatch and the steps
# =============================================================================

# The reset tasks run two steps with reset free in every cycle
[tasks]
prove       prove_mode full
cover       cover_mode full
prove_reset prove_mode reset
cover_reset cover_mode reset

# Twelve steps with reset free in every cycle, still undecided after 20
# minutes, so it has no cover task and is not part of make formal
prove_reset12 prove_mode reset12

[options]
prove_mode: mode prove
prove_mode: depth 2
cover_mode: mode cover
cover: depth 104
cover_reset: depth 24

# The induction restarts the solver for each query, so that Bitwuzla
# simplifies the whole unrolled problem at once and matches each cycle's
# checks with those of the cycle before. Incremental solving leaves them
# apart and takes many times as long.
[engines]
prove_mode: smtbmc bitwuzla -- --noincr
cover_mode: smtbmc bitwuzla

# The harness takes its initial-state signal from this module, since
# read_slang has no $initstate
[script]
read_verilog -formal <<EOT
module fv_nwl_initstate(output o_init);
  assign o_init = $initstate;
endmodule
EOT
full: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module nwl_loc --blackboxed-module nwl_ext --blackboxed-module nwl_csum --blackboxed-module nwl_key --blackboxed-module nwl_alu --blackboxed-module nwl_ram_sp --blackboxed-module nwl_secded_enc --blackboxed-module nwl_secded_dec --blackboxed-module nwl_tcam nwl_pkg.sv nwl_ram_sp.sv nwl_secded_enc.sv nwl_secded_dec.sv nwl_ucode.sv nwl_tcam.sv nwl_loc.sv nwl_ext.sv nwl_csum.sv nwl_key.sv nwl_alu.sv nwl_step.sv nwl_stage.sv nwl_disp.sv fv_nwl_reset_once.sv fv_nwl_steps.sv fv_nwl_track_held.sv fv_nwl_chain.sv --top fv_nwl_chain
reset: read_slang -G CHAIN_STEPS=2 -G RESET_ONCE=0 -D SYNTHESIS -D FORMAL --blackboxed-module nwl_loc --blackboxed-module nwl_ext --blackboxed-module nwl_csum --blackboxed-module nwl_key --blackboxed-module nwl_alu --blackboxed-module nwl_ram_sp --blackboxed-module nwl_secded_enc --blackboxed-module nwl_secded_dec --blackboxed-module nwl_tcam nwl_pkg.sv nwl_ram_sp.sv nwl_secded_enc.sv nwl_secded_dec.sv nwl_ucode.sv nwl_tcam.sv nwl_loc.sv nwl_ext.sv nwl_csum.sv nwl_key.sv nwl_alu.sv nwl_step.sv nwl_stage.sv nwl_disp.sv fv_nwl_reset_once.sv fv_nwl_steps.sv fv_nwl_track_held.sv fv_nwl_chain.sv --top fv_nwl_chain
reset12: read_slang -G CHAIN_STEPS=12 -G RESET_ONCE=0 -D SYNTHESIS -D FORMAL --blackboxed-module nwl_loc --blackboxed-module nwl_ext --blackboxed-module nwl_csum --blackboxed-module nwl_key --blackboxed-module nwl_alu --blackboxed-module nwl_ram_sp --blackboxed-module nwl_secded_enc --blackboxed-module nwl_secded_dec --blackboxed-module nwl_tcam nwl_pkg.sv nwl_ram_sp.sv nwl_secded_enc.sv nwl_secded_dec.sv nwl_ucode.sv nwl_tcam.sv nwl_loc.sv nwl_ext.sv nwl_csum.sv nwl_key.sv nwl_alu.sv nwl_step.sv nwl_stage.sv nwl_disp.sv fv_nwl_reset_once.sv fv_nwl_steps.sv fv_nwl_track_held.sv fv_nwl_chain.sv --top fv_nwl_chain
hierarchy -top fv_nwl_chain
cutpoint -blackbox
prep -top fv_nwl_chain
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
rtl/nwl_disp.sv
dv/formal/fv_nwl_reset_once.sv
dv/formal/fv_nwl_steps.sv
dv/formal/fv_nwl_track_held.sv
dv/formal/fv_nwl_chain.sv
