# =============================================================================
# coverage.mk : RTL line and branch coverage target
# =============================================================================

COV_DIR      := $(BUILD)/cov
COV_MANIFEST := $(COV_DIR)/manifest.txt
COV_FLAGS    := --coverage-line --coverage-user
COV_JOBS     ?= 3
COV_ARGS     ?=

# Run-once code is compiled without optimization to shorten the build, the
# evaluation code keeps the -O1 of the normal builds
COV_VSIM_FLAGS := $(subst -CFLAGS -O1 ,-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 ,$(VSIM_FLAGS))

# Same top module and extra flags as the top.mk build rule
COV_TOP_MODULE := tb_top
COV_TOP_FLAGS  := --timescale 1ps/1ps

define cov_newline


endef

# =============================================================================
# Manifest of builds and runs for scripts/coverage.py
# =============================================================================
cov_unit_lines = $(foreach t,$(UNIT_TESTS),unit.$(t).top = $(UNIT_$(t)_TOP)$(cov_newline)$\
  unit.$(t).src = $(UNIT_$(t)_SRC)$(cov_newline)$\
  unit.$(t).flags = $(UNIT_$(t)_FLAGS)$(cov_newline)$\
  unit.$(t).deps = $(UNIT_$(t)_DEPS)$(cov_newline)$\
  unit.$(t).args = $(UNIT_$(t)_ARGS)$(cov_newline))

cov_top_lines = $(foreach t,$(TOP_TESTS),top.$(t).args = $(TOP_$(t)_ARGS)$(cov_newline))

define cov_manifest
verilator = $(VERILATOR)
vsim_flags = $(COV_VSIM_FLAGS)
vsim_run = $(VSIM_RUN)
cov_flags = $(COV_FLAGS)
rtl_f = $(RTL_F)
top.module = $(COV_TOP_MODULE)
top.flags = $(COV_TOP_FLAGS)
top.src = $(RTL_SRC) $(TOP_TB_SRC) $(TOP_MODEL_C)
top.deps = $(TOP_MODEL_H)
top.tests = $(TOP_TESTS)
unit.tests = $(UNIT_TESTS)
$(cov_unit_lines)$(cov_top_lines)
endef

.PHONY: coverage
$(COV_DIR):
	@mkdir -p $@

coverage: | $(COV_DIR)
	$(file >$(COV_MANIFEST),$(cov_manifest))
	@python3 scripts/coverage.py --manifest $(COV_MANIFEST) --out $(COV_DIR) \
	  --waivers dv/coverage_waivers.txt --jobs $(COV_JOBS) $(COV_ARGS)
