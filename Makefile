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

define unit_rules
unit-$(1): $(call unit_bin,$(1))
	@mkdir -p $(BUILD)/unit-$(1)
	@$(call unit_bin,$(1)) $(VSIM_RUN) $$(UNIT_$(1)_ARGS) \
	  > $(BUILD)/unit-$(1)/run.log 2>&1; rc=$$$$?; \
	  grep -q '^TEST PASSED' $(BUILD)/unit-$(1)/run.log && [ $$$$rc -eq 0 ] \
	  && echo "PASS unit-$(1)" || { tail -30 $(BUILD)/unit-$(1)/run.log; echo "FAIL unit-$(1)"; exit 1; }
endef
$(foreach t,$(sort $(foreach t,$(UNIT_TESTS),$(call unit_owner,$(t)))),$(eval $(call unit_build,$(t))))
$(foreach t,$(UNIT_TESTS),$(eval $(call unit_rules,$(t))))

unit: $(addprefix unit-,$(UNIT_TESTS))

# Model folder of a test, from which a mutant build starts
model-dir-unit-%:
	@echo $(dir $(call unit_bin,$*))

model-dir-top-%:
	@echo $(dir $(TOP_BIN))

test:
	@scripts/run_tests.sh $(MULTI_CI_TESTS) $(addprefix top-,$(top_order)) test-model test-scapy $(addprefix unit-,$(UNIT_TESTS))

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
# workers of the proofs (FORMAL_JOBS) and mutant rows (MUTANTS_JOBS). Each phase
# logs to CI_DIR/PHASE.log and prints its last line, or its tail on a failure.
# The models and inputs that two phases share are made first, so that no two
# phases make the same file, and the mutants start from the unit and
# top-level builds.
CI_JOBS       ?= $(shell nproc)
CI_DIR        := $(BUILD)/ci
CI_PHASES     := lint elab test coverage formal formal-sim mutants
# Launch order: the proofs need no model and hold the longest single task,
# the two top-level models lead the longest chains, and the mutants start
# once the unit and top-level models are built
CI_FIRST      := $(COV_TOP_BIN) $(TOP_BIN) $(call multi_bin,2)
CI_ORDER      := formal mutants coverage test formal-sim elab lint
CI_INPUTS     := $(SCAPY_SETS) $(foreach n,1 2 3 4 5,$(RAND_DIR)/prog$(RAND_SEED_$(n)).nwl) \
                 $(RAND_DIR)/prog$(RAND_SEED_BP).nwl $(RAND_DIR)/prog$(RAND_SEED_BP_2).nwl \
                 $(RAND_DIR)/deep$(RAND_SEED_DEEP).nwl \
                 $(foreach n,1 2 3,$(RAND_DIR)/stride$(RAND_SEED_STRIDE_$(n)).nwl)
COV_UNIT_BINS := $(foreach top,$(COV_UNIT_TOPS),$(COV_DIR)/$(top)/V$(top))

# CPU seconds of the finished children of a shell, user and system, from
# the second line of the output of the times builtin. The whole run's figure
# less those of the phases is the CPU of the model builds and inputs.
CI_CPU := awk 'NR == 2 { split($$1, u, /[ms]/); split($$2, k, /[ms]/); \
                         printf "%d", u[1] * 60 + u[2] + k[1] * 60 + k[2] }'

.PHONY: $(addprefix ci-,$(CI_PHASES))
ci-coverage: $(COV_TOP_BIN) $(COV_UNIT_BINS) $(CI_INPUTS)
ci-test: $(TOP_BIN) $(call multi_bin,2) $(UNIT_BINS) $(CI_INPUTS)
ci-mutants: $(UNIT_BINS) $(TOP_BIN)

$(addprefix ci-,$(CI_PHASES)): ci-%:
	@mkdir -p $(CI_DIR)
	@start=$$(date +%s); log=$(CI_DIR)/$*.log; \
	  $(MAKE) --no-print-directory $* > $$log 2>&1; rc=$$?; \
	  seconds=$$(($$(date +%s) - start)); \
	  times > $(CI_DIR)/$*.times; cpu=$$($(CI_CPU) $(CI_DIR)/$*.times); \
	  if [ $$rc -eq 0 ]; then \
	    echo "PASS $* ($$seconds s, CPU $$cpu s): $$(tail -1 $$log)" | tee $(CI_DIR)/$*.result; \
	  else \
	    { tail -40 $$log; echo "FAIL $* ($$seconds s, CPU $$cpu s), log $$log"; } | tee $(CI_DIR)/$*.result; \
	  fi; \
	  exit $$rc

ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR)
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j$(CI_JOBS) --output-sync=target $(CI_FIRST) \
	    $(addprefix ci-,$(CI_ORDER)); \
	  rc=$$?; seconds=$$(($$(date +%s) - start)); \
	  times > $(CI_DIR)/ci.times; cpu=$$($(CI_CPU) $(CI_DIR)/ci.times); \
	  echo "ci: $$((seconds / 60)) min $$((seconds % 60)) s on $(CI_JOBS) jobs, CPU $$cpu s"; \
	  for phase in $(CI_PHASES); do \
	    tail -1 $(CI_DIR)/$$phase.result 2> /dev/null \
	      || { echo "FAIL $$phase (not run, a model or input it needs failed)"; rc=1; }; \
	  done; \
	  exit $$rc
