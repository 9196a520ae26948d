rtl/nwl_pkg.sv
rtl/nwl_ram_sp.sv
rtl/nwl_ram_tp.sv
rtl/nwl_rx_capture.sv
rtl/nwl_rx.sv
rtl/nwl_rx_contract.sv
rtl/nwl_wfifo.sv
rtl/nwl_disp.sv
rtl/nwl_secded_enc.sv
rtl/nwl_secded_dec.sv
rtl/nwl_ucode.sv
rtl/nwl_tcam.sv
rtl/nwl_loc.sv
rtl/nwl_ext.sv
rtl/nwl_csum.sv
rtl/nwl_alu.sv
rtl/nwl_key.sv
rtl/nwl_step.sv
rtl/nwl_stage.sv
rtl/nwl_out.sv
rtl/nwl_check_crc.sv
rtl/nwl_check.sv
rtl/nwl_commit.sv
rtl/nwl_cnt.sv
rtl/nwl_cfg.sv
rtl/nwl_top.sv
