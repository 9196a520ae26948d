# =============================================================================
# pnr.mk : OpenROAD flow layout of the units on ASAP7
# =============================================================================
# make pnr                                    every unit in PNR_UNITS, then
#                                             the gate-level checks
# make pnr PNR_UNITS=nwl_cfg                  one unit
# make pnr PNR_UNITS=nwl_rx PNR_GOAL=route    stop after detailed route
# make pnr-grt-corners-nwl_rx                 slack per corner after global route
# The gate-level checks take the final netlist of every unit laid out here
# that they can place in the design.
# Each unit runs from syn/config.mk and syn/nwl_top.sdc into build/pnr/<unit>,
# from a clean folder unless PNR_RESUME=1. The report script then reads the
# flow's final reports and fails on any missing figure or check. NWL_LAYOUT
# selects the layout sizes of syn/config.mk, which make synth never takes.
# A unit in PNR_BLOCKS is also written out as an abstract (LEF and a Liberty
# model per corner) for the unit that holds it, nwl_wfifo for nwl_rx, so it
# comes first.

PNR_UNITS   ?= nwl_cfg nwl_disp nwl_out nwl_wfifo nwl_rx_capture nwl_rx nwl_alu nwl_loc \
               nwl_csum nwl_ucode nwl_ext nwl_key nwl_tcam
PNR_BLOCKS  := nwl_wfifo nwl_rx_capture
PNR_CORES   ?= 2
PNR_GOAL    ?= finish
PNR_RESUME  ?= 0
PNR_ROOT    := $(abspath $(BUILD)/pnr)
PNR_GATE_FINAL = $(filter $(GATE_UNITS) $(GATE_PARTS),$(PNR_UNITS))

PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_ROOT)/$(1) \
           NWL_ROOT=$(CURDIR) NWL_PNR_ROOT=$(PNR_ROOT) SYN_TOP=$(1) NWL_LAYOUT=1 \
           NUM_CORES=$(PNR_CORES)
PNR_ABSTRACT = $(PNR_ROOT)/$(1)/results/asap7/$(1)/base/$(1).lef

.PHONY: pnr pnr-report

pnr:
	@status=0; \
	  for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	  done; \
	  $(MAKE) --no-print-directory pnr-report || status=1; \
	  $(MAKE) --no-print-directory gate-sim GATE_FINAL="$(PNR_GATE_FINAL)" || status=1; \
	  $(MAKE) --no-print-directory gate-reset GATE_FINAL="$(PNR_GATE_FINAL)" || status=1; \
	  $(MAKE) --no-print-directory gate-csum GATE_FINAL="$(PNR_GATE_FINAL)" || status=1; \
	  exit $$status

pnr-report:
	@python3 syn/pnr_report.py $(addprefix $(PNR_ROOT)/,$(PNR_UNITS))

pnr-nwl_rx: PNR_NEEDS = nwl_wfifo nwl_rx_capture

# Slack per corner of a unit stopped after global route, written to
# reports/.../5_corners.rpt in its folder
pnr-grt-corners-%:
	@test -s $(PNR_ROOT)/$*/results/asap7/$*/base/5_1_grt.odb \
	  || { echo "pnr: no global route of $*"; exit 1; }
	@TMPDIR=/tmp $(call PNR_FLOW,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr_grt_corners.tcl \
	  RUN_LOG_NAME_STEM=5_3_grt_corners > /dev/null 2>&1 \
	  || { echo "pnr: corner report of $* FAILED"; exit 1; }
	@sed -n '/^== paths/q;p' $(PNR_ROOT)/$*/reports/asap7/$*/base/5_corners.rpt

pnr-%:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)" \
	  || { echo "pnr: FLOW_HOME does not point at the OpenROAD flow"; exit 1; }
	@for block in $(PNR_NEEDS); do \
	  test -s $(call PNR_ABSTRACT,$$block) \
	    || { echo "pnr: no abstract of $$block, run make pnr-$$block first"; exit 1; }; \
	done
	@if [ "$(PNR_RESUME)" != 1 ]; then rm -rf $(PNR_ROOT)/$*; fi
	@mkdir -p $(PNR_ROOT)/$*
	@echo "pnr: $* to $(PNR_GOAL), log in $(PNR_ROOT)/$*/flow.log"
	@start=$$(date +%s); \
	  TMPDIR=/tmp $(call PNR_FLOW,$*) $(PNR_GOAL) >> $(PNR_ROOT)/$*/flow.log 2>&1; \
	  status=$$?; \
	  echo "elapsed $$(( $$(date +%s) - start )) s" > $(PNR_ROOT)/$*/elapsed.txt; \
	  if [ $$status != 0 ]; then \
	    tail -30 $(PNR_ROOT)/$*/flow.log; echo "pnr: $* flow FAILED"; exit 1; \
	  fi
ifneq ($(filter finish,$(PNR_GOAL)),)
	@if [ -n "$(filter $*,$(PNR_BLOCKS))" ]; then \
	  echo "pnr: abstract of $*"; \
	  TMPDIR=/tmp $(call PNR_FLOW,$*) generate_abstract >> $(PNR_ROOT)/$*/flow.log 2>&1 \
	    && test -s $(call PNR_ABSTRACT,$*) \
	    || { tail -30 $(PNR_ROOT)/$*/flow.log; echo "pnr: abstract of $* FAILED"; exit 1; }; \
	fi
endif
