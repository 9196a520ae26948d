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
VSIM_BASE  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique \
              -CFLAGS -O1 -CFLAGS -std=gnu++17
VSIM_FLAGS := $(VSIM_BASE) -j $(NPROC) --top-module
TOP_NPROC  ?= $(shell nproc)
VSIM_RUN   := +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all lint test elab mutants unit top coverage formal ci clean synth
all: lint test elab

# =============================================================================
# Unit and top-level tests
# =============================================================================
UNIT_TESTS :=
TOP_TESTS  :=
-include $(wildcard dv/unit/*/unit.mk)
$(if $(UNIT_TESTS),,$(error no unit test fragments found under dv/unit))
include dv/model/model.mk
include dv/scapy/scapy.mk
include dv/tb/top.mk
include dv/coverage.mk
include dv/formal/formal.mk
include syn/syn.mk
include syn/pnr.mk

# The Scapy tests read their packets from the build folder
coverage: $(SCAPY_SETS)

# Unit test NAME: UNIT_<NAME>_TOP, UNIT_<NAME>_SRC, optional UNIT_<NAME>_ARGS
define unit_rules
$(BUILD)/unit-$(1)/V$$(UNIT_$(1)_TOP): $$(UNIT_$(1)_SRC) $$(UNIT_$(1)_DEPS)
	@mkdir -p $(BUILD)/unit-$(1)
	$(VERILATOR) $(VSIM_FLAGS) $$(UNIT_$(1)_TOP) $$(UNIT_$(1)_FLAGS) \
	  -Mdir $(BUILD)/unit-$(1) $$(UNIT_$(1)_SRC) > $(BUILD)/unit-$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit-$(1)/build.log; exit 1; }

unit-$(1): $(BUILD)/unit-$(1)/V$$(UNIT_$(1)_TOP)
	@$(BUILD)/unit-$(1)/V$$(UNIT_$(1)_TOP) $(VSIM_RUN) $$(UNIT_$(1)_ARGS) \
	  > $(BUILD)/unit-$(1)/run.log 2>&1; rc=$$$$?; \
	  grep -q '^TEST PASSED' $(BUILD)/unit-$(1)/run.log && [ $$$$rc -eq 0 ] \
	  && echo "PASS unit-$(1)" || { tail -30 $(BUILD)/unit-$(1)/run.log; echo "FAIL unit-$(1)"; exit 1; }
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call unit_rules,$(t))))

unit: $(addprefix unit-,$(UNIT_TESTS))

test:
	@scripts/run_tests.sh test-model test-scapy $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_TESTS))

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
ci:
	$(MAKE) --no-print-directory lint
	$(MAKE) --no-print-directory elab
	$(MAKE) --no-print-directory test
	$(MAKE) --no-print-directory coverage
	$(MAKE) --no-print-directory formal
	$(MAKE) --no-print-directory mutants
