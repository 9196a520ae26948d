# =============================================================================
# unit.mk : SECDED chunk encoder and decoder unit test
# =============================================================================
UNIT_TESTS += secded
UNIT_secded_TOP  := tb_nwl_secded
UNIT_secded_SRC  := rtl/nwl_pkg.sv rtl/nwl_secded_enc.sv rtl/nwl_secded_dec.sv \
                    dv/unit/nwl_tb_unit_pkg.sv dv/unit/secded/nwl_tb_secded_pkg.sv dv/unit/secded/tb_nwl_secded.sv
UNIT_secded_ARGS := +seed=1
