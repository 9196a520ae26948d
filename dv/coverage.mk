# =============================================================================
# coverage.mk : RTL line, branch and cover point coverage
# =============================================================================

COV_FLAGS      := --coverage-line --coverage-user
COV_JOBS       ?= 3
COV_TIMEOUT    ?= 1800
COV_LCOVRC     := dv/coverage.lcovrc
COV_LINE_MIN   := 90
COV_BRANCH_MIN := 90

COV_UNIT_TOPS := $(sort $(foreach t,$(UNIT_TESTS),$(UNIT_$(t)_TOP)))
COV_DATS      := $(foreach t,$(top_order),$(COV_DIR)/dat/top-$(t).dat) \
                 $(foreach t,$(UNIT_TESTS),$(COV_DIR)/dat/unit-$(t).dat)

# A test listed as a known failure leaves no data, as any failing run, and is
# named in the report instead of failing the target
COV_KNOWN     := $(shell test -f dv/tests/known_failures.txt && cut -d' ' -f1 dv/tests/known_failures.txt)
COV_RUNS      := $(filter-out $(foreach t,$(COV_KNOWN),$(COV_DIR)/dat/$(t).dat),$(COV_DATS))

.PHONY: coverage coverage-report cov-runs

# =============================================================================
# Builds
# =============================================================================
$(COV_TOP_BIN): $(RTL_SRC) $(TOP_TB_SRC) $(TOP_MODEL_C) $(TOP_MODEL_H)
	@mkdir -p $(COV_DIR)/top
	@{ $(call vsim_model,$(COV_DIR)/top,tb_top,$(COV_JOBS),$(COV_FLAGS) --timescale 1ps/1ps \
	     $(RTL_SRC) $(TOP_TB_SRC) $(TOP_MODEL_C)); } > $(COV_DIR)/top/build.log 2>&1 \
	  || { tail -40 $(COV_DIR)/top/build.log; echo "FAIL coverage build top"; exit 1; }

# Unit testbenches sharing a top module share one build, made from the
# sources of the first test that names it
cov_first_test = $(firstword $(foreach t,$(UNIT_TESTS),$(if $(filter $(1),$(UNIT_$(t)_TOP)),$(t))))

define cov_unit_build
$(COV_DIR)/$(1)/V$(1): $$(UNIT_$(2)_SRC) $$(UNIT_$(2)_DEPS)
	@mkdir -p $(COV_DIR)/$(1)
	@{ $$(call vsim_model,$(COV_DIR)/$(1),$(1),$(COV_JOBS),$(COV_FLAGS) $$(UNIT_$(2)_FLAGS) $$(UNIT_$(2)_SRC)); } \
	  > $(COV_DIR)/$(1)/build.log 2>&1 \
	  || { tail -40 $(COV_DIR)/$(1)/build.log; echo "FAIL coverage build $(1)"; exit 1; }
endef
$(foreach top,$(COV_UNIT_TOPS),$(eval $(call cov_unit_build,$(top),$(call cov_first_test,$(top)))))

# =============================================================================
# Runs
# =============================================================================
# $(call cov_run,NAME,BINARY,ARGS,LABEL): run NAME, data in COV_DIR/dat/NAME.dat.
# A run counts only when it passes, so a failing or timed-out test leaves no
# data and fails the target. The unit and top-level test targets run this on
# TEST_BUILD=coverage, with NAME as the label (Makefile, test_run).
cov_run = mkdir -p $(COV_DIR)/dat $(COV_DIR)/logs; \
  dat=$(COV_DIR)/dat/$(1).dat; log=$(COV_DIR)/logs/$(1).log; rm -f $$dat $$dat.part; \
  timeout $(COV_TIMEOUT) $(2) $(VSIM_RUN) $(3) +verilator+coverage+file+$$dat.part > $$log 2>&1; rc=$$?; \
  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log && [ -s $$dat.part ]; then \
    mv $$dat.part $$dat; echo "PASS $(4)"; \
  else tail -30 $$log; echo "FAIL $(4) (exit $$rc, log $$log)"; exit 1; fi

define cov_unit_run
$(COV_DIR)/dat/unit-$(1).dat: $(COV_DIR)/$(UNIT_$(1)_TOP)/V$(UNIT_$(1)_TOP)
	@$$(call cov_run,unit-$(1),$(COV_DIR)/$(UNIT_$(1)_TOP)/V$(UNIT_$(1)_TOP),$$(UNIT_$(1)_ARGS),coverage run unit-$(1))
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call cov_unit_run,$(t))))

define cov_top_run
$(COV_DIR)/dat/top-$(1).dat: $(COV_TOP_BIN) $(SCAPY_SETS) $(wildcard $(TOP_CASES)/*)
	@$$(call cov_run,top-$(1),$(COV_TOP_BIN),+TEST=$(1) $$(TOP_$(1)_ARGS),coverage run top-$(1))
endef
$(foreach t,$(TOP_TESTS),$(eval $(call cov_top_run,$(t))))

cov-runs: $(COV_RUNS)

# =============================================================================
# Report
# =============================================================================
# The report alone, on the data of runs already made: make ci runs the
# tests on the coverage builds in its test phase, then this
COV_REPORT = for name in $(filter $(COV_KNOWN),$(foreach t,$(TOP_TESTS),top-$(t)) $(foreach t,$(UNIT_TESTS),unit-$(t))); do \
    echo "KNOWN-FAIL coverage run $$name: not run, listed in dv/tests/known_failures.txt"; done; \
  scripts/coverage.sh $(COV_DIR) $(COV_LCOVRC) $(COV_LINE_MIN) $(COV_BRANCH_MIN) $(COV_RUNS) || status=1

COV_TOOLS = for tool in verilator_coverage lcov genhtml; do \
    command -v $$tool > /dev/null || { echo "coverage: $$tool not found"; echo "FAIL coverage"; exit 1; }; \
  done

coverage:
	@mkdir -p $(COV_DIR)
	@$(COV_TOOLS)
	@status=0; \
	  $(MAKE) --no-print-directory -k $(call vsim_jobs,$(COV_JOBS)) cov-runs || status=1; \
	  $(COV_REPORT); \
	  if [ $$status -eq 0 ]; then echo "PASS coverage"; else echo "FAIL coverage"; exit 1; fi

coverage-report:
	@mkdir -p $(COV_DIR)
	@$(COV_TOOLS)
	@status=0; $(COV_REPORT); \
	  if [ $$status -eq 0 ]; then echo "PASS coverage"; else echo "FAIL coverage"; exit 1; fi
