# =============================================================================
# unit.mk : Shadow bank check unit test
# =============================================================================
UNIT_TESTS += check
UNIT_check_TOP  := tb_nwl_check
UNIT_check_SRC  := rtl/nwl_pkg.sv rtl/nwl_check_crc.sv rtl/nwl_check.sv dv/unit/check/tb_nwl_check.sv
UNIT_check_ARGS := +seed=1
