# =============================================================================
# multi.mk : Several instances of nwl_top on one commit strobe
# =============================================================================

MULTI_TB_SRC := $(shell cat rtl/macro/macro.f) dv/tb/nwl_tb_if.sv dv/tb/nwl_tb_chip_if.sv \
                dv/tb/nwl_tb_regs_pkg.sv dv/tb/nwl_tb_pkg.sv dv/tb/nwl_tb_clock.sv dv/tb/nwl_tb_test_pkg.sv \
                dv/tb/nwl_tb_commit_pkg.sv dv/tb/nwl_tb_multi_pkg.sv dv/tb/tb_multi.sv
MULTI_CONFIG := dv/tb/multi.vlt
MULTI_PROG   := $(TOP_CASES)/tunnel12.nwl
MULTI_NPROC  ?= $(TOP_NPROC)
multi_bin     = $(BUILD)/multi$(1)/Vtb_multi

# nwl_top is a hierarchical block, verilated and compiled once however many
# instances the testbench holds. The cover binds of nwl_cover.sv reach into
# nwl_top, so they stay out of this build.
define multi_build
$(call multi_bin,$(1)): $(RTL_SRC) $(MULTI_TB_SRC) $(MULTI_CONFIG) $(TOP_MODEL_C) $(TOP_MODEL_H) \
                        dv/gate/hier_build.sh
	@rm -rf $(BUILD)/multi$(1)
	@mkdir -p $(BUILD)
	+@/usr/bin/time -v -o $(BUILD)/multi$(1).time \
	  dv/gate/hier_build.sh $(BUILD)/multi$(1) $(MULTI_NPROC) '$(VSIM_OPT)' tb_multi -- \
	  $(VERILATOR) $(VSIM_FLAGS) tb_multi -GINSTANCES=$(1) --timescale 1ps/1ps \
	  $(MULTI_CONFIG) $(RTL_SRC) $(MULTI_TB_SRC) $(TOP_MODEL_C) \
	  || { echo "FAIL build multi$(1)"; exit 1; }
	@awk -F': ' '/Elapsed/ { wall = $$$$2 } /Maximum resident/ { peak = $$$$2 } \
	  END { printf "multi$(1) build: %s wall, %.2f GB peak resident (largest process)\n", wall, peak / 1048576 }' \
	  $(BUILD)/multi$(1).time | tee $(BUILD)/multi$(1)/build.summary
endef
$(foreach n,2 8,$(eval $(call multi_build,$(n))))

# Test NAME on MULTI_<NAME>_INSTANCES instances; the log goes beside the
# top-level logs so that its METRIC lines are collected with theirs
define multi_rules
top-$(1): $$(call multi_bin,$$(MULTI_$(1)_INSTANCES))
	@mkdir -p $(BUILD)/top
	@$$(call multi_bin,$$(MULTI_$(1)_INSTANCES)) $(VSIM_RUN) +TEST=$(1) $$(MULTI_$(1)_ARGS) \
	  > $(BUILD)/top/$(1).log 2>&1; rc=$$$$?; \
	  grep -q '^TEST PASSED' $(BUILD)/top/$(1).log && [ $$$$rc -eq 0 ] \
	  && echo "PASS top-$(1)" || { tail -30 $(BUILD)/top/$(1).log; echo "FAIL top-$(1)"; exit 1; }
endef

# CI: two instances, 64- and 65-byte frames at line rate. Outside CI: eight
# instances with the eight traffic profiles, 500 rounds.
MULTI_TESTS             := multi2_commit multi8_commit
MULTI_CI_TESTS          := top-multi2_commit
MULTI_multi2_commit_INSTANCES := 2
MULTI_multi2_commit_ARGS      := +SEED=301 +PROG=$(MULTI_PROG) +ROUNDS=120
MULTI_multi8_commit_INSTANCES := 8
MULTI_multi8_commit_ARGS      := +SEED=302 +PROG=$(MULTI_PROG) +ROUNDS=500
$(foreach t,$(MULTI_TESTS),$(eval $(call multi_rules,$(t))))

.PHONY: $(addprefix top-,$(MULTI_TESTS))
