# =============================================================================
# contract.sby : Window FIFO no-drop proof under the start rate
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
read_slang -D SYNTHESIS -D FORMAL nwl_pkg.sv nwl_ram_tp.sv nwl_wfifo.sv nwl_rx_capture.sv nwl_rx.sv fv_nwl_reset_first.sv fv_nwl_contract.sv --top fv_nwl_contract
prep -top fv_nwl_contract

[files]
rtl/nwl_pkg.sv
rtl/nwl_ram_tp.sv
rtl/nwl_wfifo.sv
rtl/nwl_rx_capture.sv
rtl/nwl_rx.sv
dv/formal/fv_nwl_reset_first.sv
dv/formal/fv_nwl_contract.sv
