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
cover: depth 16

[engines]
smtbmc bitwuzla

# Only the bank bit of a window is checked, so every other RAM and register
# bit is removed. The RAMs are mapped to flops first, because Yosys keeps the
# full width of a memory cell.
[script]
read_slang -D SYNTHESIS -D FORMAL nwl_pkg.sv fv_nwl_pkg.sv nwl_ram_tp.sv nwl_wfifo.sv nwl_rx_capture.sv nwl_rx.sv nwl_commit.sv fv_nwl_reset_first.sv fv_nwl_rx_commit.sv fv_nwl_step_count.sv fv_nwl_front.sv --top fv_nwl_front
prep -top fv_nwl_front
flatten
bmuxmap
demuxmap
splitcells
opt_clean
memory_map
opt_clean
splitcells t:$dff t:$mux
opt_clean
splitcells
opt_clean

[files]
rtl/nwl_pkg.sv
dv/formal/fv_nwl_pkg.sv
rtl/nwl_ram_tp.sv
rtl/nwl_wfifo.sv
rtl/nwl_rx_capture.sv
rtl/nwl_rx.sv
rtl/nwl_commit.sv
dv/formal/fv_nwl_reset_first.sv
dv/formal/fv_nwl_rx_commit.sv
dv/formal/fv_nwl_step_count.sv
dv/formal/fv_nwl_front.sv
