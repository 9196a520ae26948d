# =============================================================================
# syn.mk : OpenROAD flow synthesis and slow-corner timing
# =============================================================================
# make -j2 synth                              whole design
# make synth SYN_TOP=nwl_rx                   one unit
# make synth-sta                              timing again, same netlists
# The whole design is synthesized in two parts, nwl_stage alone and nwl_top
# with nwl_stage as a black box, which -j2 runs side by side. One OpenSTA run
# then links the top netlist with the stage netlist for all twelve stage
# instances. The twelve stages are one module, since the step number is a
# strap input, so its netlist is built once.
# The flow writes to build/syn/<top>, from a clean folder every time, since
# the flow does not track changes of the config. Synthesis and timing run
# under an address-space limit, so that a large run cannot starve the
# machine. Timing of the whole design needs more than 16 GB, so it has a
# limit of its own.

SYN_TOP       ?= nwl_top
SYN_PARAMS    ?=
SYN_MEM_LIMIT ?= 16000000000
SYN_STA_LIMIT ?= 20000000000
SYN_THREADS   ?= 2
SYN_DIR       := $(abspath $(BUILD)/syn/$(SYN_TOP))
SYN_LIMIT      = prlimit --as=$(SYN_MEM_LIMIT)
SYN_TIME       = /usr/bin/time -f "%e s, peak %M KB"

# $(call syn_flow,DIR,TOP,BLACKBOXES,OPTIONS) runs the flow for one part
syn_flow = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(1) \
           NWL_ROOT=$(CURDIR) SYN_TOP=$(2) SYN_PARAMS="$(SYN_PARAMS)" \
           SYN_BLACKBOXES="$(3)" $(4)
syn_netlist = $(1)/results/asap7/$(2)/base/1_2_yosys.v

# =============================================================================
# Parts
# =============================================================================
# The top part is flattened around its black boxes
ifeq ($(SYN_TOP),nwl_top)
SYN_PARTS := stage top
else
SYN_PARTS := unit
endif

SYN_stage_DIR   := $(SYN_DIR)/stage
SYN_stage_TOP   := nwl_stage
SYN_stage_BOXES :=
SYN_stage_OPTS  :=

SYN_top_DIR     := $(SYN_DIR)/top
SYN_top_TOP     := nwl_top
SYN_top_BOXES   := nwl_stage
SYN_top_OPTS    := SYNTH_HIERARCHICAL=0

SYN_unit_DIR    := $(SYN_DIR)
SYN_unit_TOP    := $(SYN_TOP)
SYN_unit_BOXES  :=
SYN_unit_OPTS   :=

# OpenSTA reads no parameter overrides, which black-box instances can carry,
# so they are removed from the netlist copy that is timed.
SYN_NETLISTS := $(foreach part,$(SYN_PARTS),$(SYN_$(part)_DIR)/netlist_sta.v)

.PHONY: synth synth-sta synth-flow-check $(addprefix synth-part-,$(SYN_PARTS))

synth-flow-check:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)" \
	  || { echo "synth: FLOW_HOME does not point at the OpenROAD flow"; exit 1; }

define syn_part_rule
synth-part-$(1): synth-flow-check
	@rm -rf $(SYN_$(1)_DIR)
	@mkdir -p $(SYN_$(1)_DIR)
	@echo "synth: $(SYN_$(1)_TOP) $(SYN_PARAMS), log in $(SYN_$(1)_DIR)/flow.log"
	@TMPDIR=/tmp $(SYN_TIME) -o $(SYN_$(1)_DIR)/time.txt $(SYN_LIMIT) \
	  $(call syn_flow,$(SYN_$(1)_DIR),$(SYN_$(1)_TOP),$(SYN_$(1)_BOXES),$(SYN_$(1)_OPTS)) \
	  $(call syn_netlist,$(SYN_$(1)_DIR),$(SYN_$(1)_TOP)) > $(SYN_$(1)_DIR)/flow.log 2>&1 \
	  || { tail -30 $(SYN_$(1)_DIR)/flow.log; echo "synth: $(SYN_$(1)_TOP) flow FAILED"; exit 1; }
	@perl -0pe 's/(\n\s+\w+) #\(\n(?:\s+\.\w+\([^)]*\),?\n)+\s+\)/$$$$1/g' \
	  $(call syn_netlist,$(SYN_$(1)_DIR),$(SYN_$(1)_TOP)) > $(SYN_$(1)_DIR)/netlist_sta.v
	@echo "synth: $(SYN_$(1)_TOP) done, $$$$(cat $(SYN_$(1)_DIR)/time.txt)"
endef
$(foreach part,$(SYN_PARTS),$(eval $(call syn_part_rule,$(part))))

# =============================================================================
# Timing of the linked design
# =============================================================================
synth: $(addprefix synth-part-,$(SYN_PARTS))
	@$(MAKE) --no-print-directory synth-sta

synth-sta: synth-flow-check
	@for netlist in $(SYN_NETLISTS); do \
	  test -s $$netlist || { echo "synth: $$netlist missing"; exit 1; }; done
	@rm -f $(SYN_DIR)/sta.log $(SYN_DIR)/sta_time.txt $(SYN_DIR)/figures.txt
	@echo "synth: OpenSTA on $(SYN_TOP), log in $(SYN_DIR)/sta.log"
	@libs=$$($(call syn_flow,$(SYN_DIR),$(SYN_TOP),,) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
	  test -n "$$libs" || { echo "synth: no Liberty files from the flow"; exit 1; }; \
	  SYN_LIBS="$$libs" SYN_TOP=$(SYN_TOP) SYN_NETLIST="$(SYN_NETLISTS)" \
	  SYN_SDC=$(CURDIR)/syn/nwl_top.sdc SYN_THREADS=$(SYN_THREADS) \
	  $(SYN_TIME) -o $(SYN_DIR)/sta_time.txt prlimit --as=$(SYN_STA_LIMIT) \
	  sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_DIR)/sta.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/sta.log; echo "synth: OpenSTA FAILED"; exit 1; }
	@echo "synth: OpenSTA done, $$(cat $(SYN_DIR)/sta_time.txt)"
	@python3 syn/report.py $(SYN_DIR)/sta.log | tee $(SYN_DIR)/figures.txt; \
	  exit $${PIPESTATUS[0]}
