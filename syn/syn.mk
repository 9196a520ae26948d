# =============================================================================
# syn.mk : OpenROAD flow synthesis and slow-corner timing
# =============================================================================
# make synth                                  whole design
# make synth SYN_TOP=nwl_rx                   one unit
# make synth SYN_TOP=nwl_stage SYN_PARAMS="STEP 0"
# make synth SYN_STAGES=blackbox              top around black-box stages
# make synth SYN_STAGES=netlist               top with the STEP 0 stage netlist
# The flow writes to build/syn/<top>, from a clean folder every time, since the
# flow does not track changes of the config. Synthesis runs under an
# address-space limit, so that a large run cannot starve the machine.

SYN_TOP       ?= nwl_top
SYN_PARAMS    ?=
SYN_MEM_LIMIT ?= 16000000000
SYN_DIR       := $(abspath $(BUILD)/syn/$(SYN_TOP))
SYN_BLACKBOXES :=
SYN_FLAT       :=

# SYN_STAGES=blackbox synthesizes the top with nwl_stage as a black box and
# times the rest of the design around the twelve stage instances.
# SYN_STAGES=netlist also links the nwl_stage netlist built with STEP 0 for
# every stage. STEP sets only constants of a stage, so this stands for the
# whole design when its own run takes too long.
SYN_STAGES ?=
ifneq ($(SYN_STAGES),)
SYN_DIR        := $(abspath $(BUILD)/syn/$(SYN_TOP)_stage_$(SYN_STAGES))
SYN_BLACKBOXES := nwl_stage
SYN_FLAT       := SYNTH_HIERARCHICAL=0
endif

# OpenSTA reads no parameter overrides, which the black-box stage instances
# carry, so they are removed from the netlist copy that is timed.
SYN_RESULTS   := $(SYN_DIR)/results/asap7/$(SYN_TOP)/base
SYN_NETLISTS  := $(SYN_DIR)/netlist_sta.v
ifeq ($(SYN_STAGES),netlist)
SYN_NETLISTS  += $(abspath $(BUILD)/syn/nwl_stage/results/asap7/nwl_stage/base/1_2_yosys.v)
endif
SYN_FLOW       = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                 DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_DIR) \
                 NWL_ROOT=$(CURDIR) SYN_TOP=$(SYN_TOP) SYN_PARAMS="$(SYN_PARAMS)" \
                 SYN_BLACKBOXES="$(SYN_BLACKBOXES)" $(SYN_FLAT)
SYN_LIMIT      = prlimit --as=$(SYN_MEM_LIMIT)

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)" \
	  || { echo "synth: FLOW_HOME does not point at the OpenROAD flow"; exit 1; }
	@rm -rf $(SYN_DIR)
	@mkdir -p $(SYN_DIR)
	@echo "synth: $(SYN_TOP) $(SYN_PARAMS), log in $(SYN_DIR)/flow.log"
	@TMPDIR=/tmp $(SYN_LIMIT) $(SYN_FLOW) $(SYN_RESULTS)/1_2_yosys.v > $(SYN_DIR)/flow.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/flow.log; echo "synth: flow FAILED"; exit 1; }
	@perl -0pe 's/(\n\s+\w+) #\(\n(?:\s+\.\w+\([^)]*\),?\n)+\s+\)/$$1/g' \
	  $(SYN_RESULTS)/1_2_yosys.v > $(SYN_DIR)/netlist_sta.v
	@for netlist in $(filter-out $(SYN_DIR)/%,$(SYN_NETLISTS)); do \
	  test -f $$netlist || { echo "synth: $$netlist missing, run the stage first"; exit 1; }; done
	@libs=$$($(SYN_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
	  test -n "$$libs" || { echo "synth: no Liberty files from the flow"; exit 1; }; \
	  SYN_LIBS="$$libs" SYN_TOP=$(SYN_TOP) SYN_NETLIST="$(SYN_NETLISTS)" \
	  SYN_SDC=$(CURDIR)/syn/nwl_top.sdc \
	  $(SYN_LIMIT) sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_DIR)/sta.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/sta.log; echo "synth: OpenSTA FAILED"; exit 1; }
	@python3 syn/report.py $(SYN_DIR)/sta.log | tee $(SYN_DIR)/figures.txt; \
	  exit $${PIPESTATUS[0]}
