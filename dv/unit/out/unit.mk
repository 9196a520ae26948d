# =============================================================================
# unit.mk : Result merge and FIFO unit test
# =============================================================================
UNIT_TESTS += out
UNIT_out_TOP  := tb_nwl_out
UNIT_out_SRC  := rtl/nwl_pkg.sv rtl/macro/fakeregfile_32x46.sv rtl/nwl_ram_tp.sv rtl/nwl_out.sv \
                 dv/unit/nwl_tb_unit_pkg.sv dv/unit/out/tb_nwl_out.sv
UNIT_out_ARGS := +seed=1
