# =============================================================================
# Makefile : Newlyn-PRS lint, elaboration and test targets
# =============================================================================

SHELL     := /bin/bash
BUILD     ?= build
NPROC     ?= $(shell nproc)
VERILATOR ?= verilator
SEED      ?= 1

RTL_F     := rtl/nwl_top.f
RTL_SRC   := $(shell cat $(RTL_F))

# Simulation builds: assertions on, random initial state
VSIM_BASE  := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique --output-groups 0 -CFLAGS -std=gnu++17
VSIM_FLAGS := $(VSIM_BASE) --top-module
TOP_NPROC  ?= $(shell nproc)
VSIM_RUN   := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Evaluation code at -O1, run-once code without optimization
VSIM_OPT   := OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=

# Builds that the unit and top-level test targets run on: plain (make test),
# or coverage, the builds of make coverage with assertions on, where each run
# also writes the test's coverage data (make ci)
TEST_BUILD  ?= plain
COV_DIR     := $(BUILD)/cov
COV_TOP_BIN := $(COV_DIR)/top/Vtb_top
$(if $(filter plain coverage,$(TEST_BUILD)),,$(error TEST_BUILD must be plain or coverage))

# $(call test_run,NAME,BINARY,ARGS,LOG) runs test NAME and prints PASS NAME,
# or the tail of its log and FAIL NAME. On the coverage builds the run writes
# COV_DIR/dat/NAME.dat, kept only when the test passes, and logs to
# COV_DIR/logs/NAME.log instead of LOG (cov_run in dv/coverage.mk).
test_run = $(if $(filter coverage,$(TEST_BUILD)),$(call cov_run,$(1),$(2),$(3),$(1)),\
  $(2) $(VSIM_RUN) $(3) > $(4) 2>&1; rc=$$?; \
  grep -q '^TEST PASSED' $(4) && [ $$rc -eq 0 ] \
  && echo "PASS $(1)" || { tail -30 $(4); echo "FAIL $(1)"; exit 1; })

# =============================================================================
# Verilator model build
# =============================================================================
# $(call vsim_model,MDIR,TOP,JOBS,ARGS) verilates into MDIR.gen and copies
# into MDIR only the files whose text changed, so the C++ compile redoes only
# those. A change of options or flags clears the objects. The compile joins
# the caller's job server, else it runs JOBS jobs. MDIR.gen must stay at the
# depth of MDIR, as the generated make files name the C sources relatively.
vsim_jobs  = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(1))
vsim_model = mkdir -p $(1) $(1).gen \
  && $(VERILATOR) $(VSIM_FLAGS) $(2) -Mdir $(1).gen $(4) \
  && { echo '$(VSIM_OPT)' | cat - $(1).gen/V$(2).mk | cmp -s - $(1)/flags.txt \
       || { rm -f $(1)/*.o $(1)/*.gch $(1)/*.a $(1)/V$(2); \
            echo '$(VSIM_OPT)' | cat - $(1).gen/V$(2).mk > $(1)/flags.txt; }; } \
  && for file in $(1).gen/*; do \
       cmp -s $$file $(1)/$$(basename $$file) || cp $$file $(1)/; \
     done \
  && $(MAKE) --no-print-directory -C $(1) -f V$(2).mk $(VSIM_OPT) $(call vsim_jobs,$(3)) V$(2)

.PHONY: all lint test elab mutants unit top coverage formal ci clean synth
all: lint test elab

# =============================================================================
# Unit and top-level tests
# =============================================================================
UNIT_TESTS :=
TOP_TESTS  :=

# Run order of the top-level tests: those taking more than 10 s of CPU
# first, longest first, so that no long run starts last in a phase
TOP_FIRST  := commit_random65 commit_random64 commit_random_long linerate64 linerate65 \
              linerate64_std linerate65_std gap_saturate commit_reset_check commit_reset_drain \
              random_sizes reset_burst reset_traffic prog_swap backpressure wdrop_long wdrop_commit \
              win_overflow_commit wdrop_bp commit_check_busy wdrop_lanes linerate65_mpls \
              linerate64_mpls
top_order   = $(filter $(TOP_TESTS),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(TOP_TESTS))
-include $(wildcard dv/unit/*/unit.mk)
$(if $(UNIT_TESTS),,$(error no unit test fragments found under dv/unit))
include dv/model/model.mk
include dv/scapy/scapy.mk
include dv/tb/top.mk
include dv/coverage.mk
include dv/formal/formal.mk
include syn/syn.mk
include syn/pnr.mk
include dv/gate/gate.mk
include dv/tb/multi.mk

# The Scapy tests read their packets from the build folder
coverage: $(SCAPY_SETS)

# Unit test NAME: UNIT_<NAME>_TOP, UNIT_<NAME>_SRC, optional UNIT_<NAME>_ARGS.
# Tests naming the same top module share the build of the first of them.
# The unit builds leave out Verilator's DFG pass, whose renumbered temporaries
# change the model header on most one-line RTL changes. With the header kept,
# a mutant build recompiles only the few C++ files the fault touches.
UNIT_VFLAGS := -fno-dfg
unit_owner = $(firstword $(foreach t,$(UNIT_TESTS),$(if $(filter $(UNIT_$(1)_TOP),$(UNIT_$(t)_TOP)),$(t))))
unit_bin   = $(BUILD)/unit-$(call unit_owner,$(1))/V$(UNIT_$(1)_TOP)
UNIT_BINS := $(sort $(foreach t,$(UNIT_TESTS),$(call unit_bin,$(t))))

define unit_build
$(BUILD)/unit-$(1)/V$$(UNIT_$(1)_TOP): $$(UNIT_$(1)_SRC) $$(UNIT_$(1)_DEPS)
	@mkdir -p $(BUILD)/unit-$(1)
	@{ $$(call vsim_model,$(BUILD)/unit-$(1),$$(UNIT_$(1)_TOP),$(NPROC),$(UNIT_VFLAGS) $$(UNIT_$(1)_FLAGS) $$(UNIT_$(1)_SRC)); } \
	  > $(BUILD)/unit-$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit-$(1)/build.log; echo "FAIL build unit-$(1)"; exit 1; }
endef

# Binary that test NAME runs on the builds of TEST_BUILD
unit_test_bin = $(if $(filter coverage,$(TEST_BUILD)),$(COV_DIR)/$(UNIT_$(1)_TOP)/V$(UNIT_$(1)_TOP),$(call unit_bin,$(1)))

define unit_rules
unit-$(1): $(call unit_test_bin,$(1))
	@mkdir -p $(BUILD)/unit-$(1)
	@$$(call test_run,unit-$(1),$(call unit_test_bin,$(1)),$$(UNIT_$(1)_ARGS),$(BUILD)/unit-$(1)/run.log)
endef
$(foreach t,$(sort $(foreach t,$(UNIT_TESTS),$(call unit_owner,$(t)))),$(eval $(call unit_build,$(t))))
$(foreach t,$(UNIT_TESTS),$(eval $(call unit_rules,$(t))))

unit: $(addprefix unit-,$(UNIT_TESTS))

# Model folder of a test, from which a mutant build starts
model-dir-unit-%:
	@echo $(dir $(call unit_bin,$*))

model-dir-top-%:
	@echo $(dir $(TOP_BIN))

# make test TEST_BUILD=coverage (make ci) runs the same targets on the
# coverage builds, except the two-instance test, whose build holds no
# coverage points; the METRIC lines are taken from the logs of the build run
TEST_LOGS := $(if $(filter coverage,$(TEST_BUILD)),$(patsubst top-%,$(BUILD)/top/%.log,$(MULTI_CI_TESTS)) \
               $(COV_DIR)/logs/top-*.log,$(BUILD)/top/*.log)

test:
	@TEST_LOGS='$(TEST_LOGS)' scripts/run_tests.sh $(MULTI_CI_TESTS) $(addprefix top-,$(top_order)) \
	  test-model test-scapy $(addprefix unit-,$(UNIT_TESTS))

# =============================================================================
# Lint and elaboration
# =============================================================================
lint:
	@scripts/lint.sh $(RTL_F)

elab:
	@scripts/elab.sh $(RTL_F) $(BUILD)/elab

# =============================================================================
# Mutants
# =============================================================================
mutants:
	@python3 scripts/mutants.py run

clean:
	rm -rf $(BUILD)

# =============================================================================
# Continuous integration
# =============================================================================
# The phases run at once under one job server of CI_JOBS slots, beside the
# workers of the proofs (FORMAL_JOBS) and mutant rows (MUTANTS_JOBS); all
# three default to counts from nproc. Each phase logs to CI_DIR/PHASE.log and
# prints its last line, or its tail on a failure. The test phase runs every
# unit and top-level test once, on the coverage builds with assertions on
# (make test TEST_BUILD=coverage): each run gives the test's verdict and its
# coverage data, and the coverage phase then merges and checks the data
# (make coverage-report). The mutant rows start from the plain unit builds,
# which only they use.
CI_JOBS       ?= $(shell nproc)
CI_DIR        := $(BUILD)/ci
CI_PHASES     := lint elab test coverage formal formal-sim mutants
CI_GOAL_test     := test TEST_BUILD=coverage
CI_GOAL_coverage := coverage-report
# Launch order: the coverage top-level model leads the longest chain, then
# the proofs, which need no model, and the mutants once their models are built
CI_MULTI_BINS  = $(sort $(foreach t,$(MULTI_CI_TESTS),$(call multi_bin,$(MULTI_$(t:top-%=%)_INSTANCES))))
CI_FIRST      := $(COV_TOP_BIN) $(CI_MULTI_BINS)
CI_ORDER      := formal mutants test coverage formal-sim elab lint
COV_UNIT_BINS := $(foreach top,$(COV_UNIT_TOPS),$(COV_DIR)/$(top)/V$(top))
# Plain unit builds of the unit tests that mutant rows name, from which the
# rows' builds start. No top-level build is made for them: the one top-level
# row adds a hierarchical reference that rebuilds nearly the whole model.
MUTANT_TESTS  := $(shell awk -F'\t' '!/^\#/ && $$8 ~ /^unit-/ { print substr($$8, 6) }' dv/mutants/mutants.tsv | sort -u)
MUTANT_SEEDS  := $(sort $(foreach t,$(filter $(UNIT_TESTS),$(MUTANT_TESTS)),$(call unit_bin,$(t))))
CI_TESTS      := $(words $(MULTI_CI_TESTS) $(TOP_TESTS) test-model test-scapy $(UNIT_TESTS))

# CPU seconds of the finished children of a shell, user and system, from
# the second line of the output of the times builtin. The whole run's figure
# less those of the phases is the CPU of the model builds.
CI_CPU := awk 'NR == 2 { split($$1, u, /[ms]/); split($$2, k, /[ms]/); \
                         printf "%d", u[1] * 60 + u[2] + k[1] * 60 + k[2] }'

# A phase ends without error whatever its verdict, so that the coverage
# phase follows the test phase also when a test fails; make ci takes the
# verdicts from the result files
.PHONY: $(addprefix ci-,$(CI_PHASES))
ci-test: $(COV_TOP_BIN) $(COV_UNIT_BINS) $(CI_MULTI_BINS)
ci-coverage: ci-test
ci-mutants: $(MUTANT_SEEDS)

$(addprefix ci-,$(CI_PHASES)): ci-%:
	@mkdir -p $(CI_DIR)
	@start=$$(date +%s); log=$(CI_DIR)/$*.log; \
	  $(MAKE) --no-print-directory $(or $(CI_GOAL_$*),$*) > $$log 2>&1; rc=$$?; \
	  seconds=$$(($$(date +%s) - start)); \
	  times > $(CI_DIR)/$*.times; cpu=$$($(CI_CPU) $(CI_DIR)/$*.times); \
	  if [ $$rc -eq 0 ]; then \
	    echo "PASS $* ($$seconds s, CPU $$cpu s): $$(tail -1 $$log)" | tee $(CI_DIR)/$*.result; \
	  else \
	    { tail -40 $$log; echo "FAIL $* ($$seconds s, CPU $$cpu s), log $$log"; } | tee $(CI_DIR)/$*.result; \
	  fi

ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR)
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j$(CI_JOBS) --output-sync=target $(CI_FIRST) \
	    $(addprefix ci-,$(CI_ORDER)); \
	  rc=$$?; seconds=$$(($$(date +%s) - start)); \
	  times > $(CI_DIR)/ci.times; cpu=$$($(CI_CPU) $(CI_DIR)/ci.times); \
	  echo "ci: $$((seconds / 60)) min $$((seconds % 60)) s on $(CI_JOBS) jobs, CPU $$cpu s"; \
	  for phase in $(CI_PHASES); do \
	    line=$$(tail -1 $(CI_DIR)/$$phase.result 2> /dev/null) \
	      || line="FAIL $$phase (not run, a model or input it needs failed)"; \
	    echo "$$line"; [[ $$line == PASS* ]] || rc=1; \
	  done; \
	  tally=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CI_DIR)/test.log 2> /dev/null | tail -1); \
	  echo "$${tally:-0 passed, $(CI_TESTS) failed}"; \
	  exit $$rc
