UNIT_TESTS += cfg
UNIT_cfg_TOP  := tb_nwl_cfg
UNIT_cfg_SRC  := rtl/nwl_pkg.sv rtl/nwl_check_crc.sv rtl/nwl_check.sv rtl/nwl_commit.sv rtl/nwl_cnt.sv rtl/nwl_cfg.sv \
                 dv/unit/nwl_tb_unit_pkg.sv dv/tb/nwl_tb_regs_pkg.sv dv/unit/cfg/tb_nwl_cfg.sv
UNIT_cfg_ARGS := +seed=1

# Consistency rules of the check through the register block
UNIT_TESTS += cfg_rules
UNIT_cfg_rules_TOP  := tb_nwl_cfg
UNIT_cfg_rules_SRC  := $(UNIT_cfg_SRC)
UNIT_cfg_rules_ARGS := +seed=2 +check_rules
