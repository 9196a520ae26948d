# =============================================================================
# unit.mk : Step datapath unit test registration
# =============================================================================
UNIT_TESTS += extalu
UNIT_extalu_TOP  := tb_nwl_extalu
UNIT_extalu_SRC  := rtl/nwl_pkg.sv rtl/nwl_loc.sv rtl/nwl_ext.sv rtl/nwl_alu.sv \
                    dv/unit/nwl_tb_unit_pkg.sv dv/unit/extalu/tb_nwl_extalu.sv
UNIT_extalu_ARGS := +seed=1
