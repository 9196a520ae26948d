# =============================================================================
# unit.mk : Header checksum unit test registration
# =============================================================================
UNIT_TESTS += csum
UNIT_csum_TOP  := tb_nwl_csum
UNIT_csum_SRC  := rtl/nwl_pkg.sv rtl/nwl_csum.sv dv/unit/nwl_tb_unit_pkg.sv dv/unit/csum/tb_nwl_csum.sv
UNIT_csum_ARGS := +seed=1
