# =============================================================================
# unit.mk : Engine dispatch unit test
# =============================================================================
UNIT_TESTS += disp
UNIT_disp_TOP  := tb_nwl_disp
UNIT_disp_SRC  := rtl/nwl_pkg.sv rtl/nwl_disp.sv dv/unit/nwl_tb_unit_pkg.sv dv/unit/disp/tb_nwl_disp.sv
UNIT_disp_ARGS := +seed=1
