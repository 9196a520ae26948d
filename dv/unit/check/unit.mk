# =============================================================================
# unit.mk : Shadow bank check unit test
# =============================================================================
UNIT_TESTS += check
UNIT_check_TOP  := tb_nwl_check
UNIT_check_SRC  := rtl/nwl_pkg.sv rtl/nwl_check_crc.sv rtl/nwl_check.sv rtl/macro/fakeram7_64x28.sv rtl/nwl_ram_sp.sv \
                   rtl/nwl_secded_enc.sv rtl/nwl_secded_dec.sv rtl/nwl_ucode.sv dv/unit/nwl_tb_unit_pkg.sv \
                   dv/unit/secded/nwl_tb_secded_pkg.sv dv/unit/check/tb_nwl_check.sv
UNIT_check_ARGS := +seed=1
