# =============================================================================
# gate.mk : Gate-level top-level test and reset from X
# =============================================================================
# make gate-sim     top-level test in Verilator with the unit netlists
# make gate-reset   Icarus from X, control outputs known after reset
# Both run outside CI. The unit netlists come from make synth, one unit at a
# time, and are rebuilt when the RTL or the flow setup changes.

GATE_DIR       := $(BUILD)/gate
GATE_UNITS     := nwl_rx nwl_disp nwl_out nwl_cfg
GATE_TEST      ?= cases_std
GATE_MEM_LIMIT ?= 6000000000
GATE_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MACRO_LIB  = $(FLOW_HOME)/platforms/asap7/lib/NLDM

gate_netlist    = $(BUILD)/syn/$(1)/results/asap7/$(1)/base/1_2_yosys.v
GATE_NETLISTS  := $(foreach unit,$(GATE_UNITS),$(call gate_netlist,$(unit)))

# The units and the files that only they use give way to the netlists
GATE_RTL_OUT   := rtl/nwl_rx.sv rtl/nwl_rx_contract.sv rtl/nwl_wfifo.sv rtl/nwl_ram_tp.sv \
                  rtl/nwl_disp.sv rtl/nwl_out.sv rtl/nwl_check_crc.sv rtl/nwl_check.sv \
                  rtl/nwl_commit.sv rtl/nwl_cnt.sv rtl/nwl_cfg.sv
GATE_RTL       := $(filter-out $(GATE_RTL_OUT),$(RTL_SRC))
GATE_STAGE_RTL := $(filter-out rtl/nwl_top.sv,$(GATE_RTL))

# The coverage binds name internal signals of the units, so they stay out
GATE_TB_SRC    := $(filter-out dv/tb/nwl_cover.sv,$(TOP_TB_SRC))
GATE_MACRO_SRC := $(shell cat rtl/macro/macro.f)

GATE_SIM_DIR   := $(GATE_DIR)/sim
GATE_SIM_BIN   := $(GATE_SIM_DIR)/Vtb_top
GATE_RESET_DIR := $(GATE_DIR)/reset
GATE_RESET_VVP := $(GATE_RESET_DIR)/tb_gate_reset.vvp
GATE_STAGE_DIR := $(GATE_DIR)/stage
GATE_STAGE     := $(GATE_STAGE_DIR)/nwl_stage.v

.PHONY: gate-sim gate-reset gate-tools

gate-tools:
	@test -n "$(FLOW_HOME)" && test -d "$(GATE_CELL_DIR)" \
	  || { echo "gate: FLOW_HOME does not hold the ASAP7 cell models"; exit 1; }
	@for tool in $(VERILATOR) iverilog vvp yosys prlimit; do \
	  command -v $$tool > /dev/null || { echo "gate: $$tool not found"; exit 1; }; done

# =============================================================================
# Unit netlists
# =============================================================================
define gate_netlist_rule
$(call gate_netlist,$(1)): $(RTL_SRC) syn/config.mk syn/syn.mk
	$(MAKE) --no-print-directory synth SYN_TOP=$(1)
	@test -s $$@ || { echo "gate: $$@ missing after synthesis"; exit 1; }
endef
$(foreach unit,$(GATE_UNITS),$(eval $(call gate_netlist_rule,$(unit))))

# The simulation builds do not warn on width, so the port widths of each
# netlist are compared with those of its RTL.
GATE_PORT_CHECKS := $(foreach unit,$(GATE_UNITS),$(GATE_DIR)/ports/$(unit).ok)

define gate_port_rule
$(GATE_DIR)/ports/$(1).ok: $(call gate_netlist,$(1)) $(RTL_SRC) | gate-tools
	@mkdir -p $(GATE_DIR)/ports
	@TMPDIR=/tmp yosys -q -p " \
	  read_liberty -lib $(GATE_MACRO_LIB)/fakeram7_64x28.lib $(GATE_MACRO_LIB)/fakeregfile_32x46.lib; \
	  read_slang -D SYNTHESIS --no-implicit-memories --top $(1) $(filter-out rtl/nwl_top.sv,$(RTL_SRC)); \
	  hierarchy -top $(1); tee -q -o $(GATE_DIR)/ports/$(1).rtl portlist $(1)" \
	  || { echo "gate: port list of $(1) RTL FAILED"; exit 1; }
	@grep -E '^(input|output) ' $(GATE_DIR)/ports/$(1).rtl | sort > $(GATE_DIR)/ports/$(1).rtl.sorted
	@awk '/^module/ { body = 1 } body && /^  (input|output) / { sub(";", ""); \
	  print $$$$1, (NF == 2 ? "[0:0]" : $$$$2), $$$$NF } /^  wire _/ { exit }' $$< | sort > $(GATE_DIR)/ports/$(1).net
	@test -s $(GATE_DIR)/ports/$(1).net && diff $(GATE_DIR)/ports/$(1).rtl.sorted $(GATE_DIR)/ports/$(1).net \
	  || { echo "gate: ports of the $(1) netlist differ from its RTL"; exit 1; }
	@touch $$@
endef
$(foreach unit,$(GATE_UNITS),$(eval $(call gate_port_rule,$(unit))))

# =============================================================================
# Top-level test in Verilator
# =============================================================================
# The list of files that Verilator read is checked, so that a unit RTL file
# cannot stand in for its netlist.
$(GATE_SIM_BIN): $(GATE_NETLISTS) $(GATE_PORT_CHECKS) $(GATE_RTL) $(GATE_TB_SRC) $(TOP_MODEL_C) $(TOP_MODEL_H) \
                 dv/gate/gate.mk | gate-tools
	@mkdir -p $(GATE_SIM_DIR)
	@echo "gate-sim: building, log in $(GATE_SIM_DIR)/build.log"
	@cells="$(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v"; \
	  echo "$(VERILATOR) ... $$cells $(GATE_NETLISTS) $(GATE_RTL) $(GATE_TB_SRC)" \
	    > $(GATE_SIM_DIR)/build.log; \
	  /usr/bin/time -f "gate-sim build: %e s, peak %M KB" prlimit --as=$(GATE_MEM_LIMIT) \
	  $(VERILATOR) $(VSIM_BASE) --build -j $(TOP_NPROC) -MAKEFLAGS "$(VSIM_OPT)" --top-module tb_top --timescale 1ps/1ps \
	    -Mdir $(GATE_SIM_DIR) $$cells $(GATE_NETLISTS) $(GATE_RTL) $(GATE_TB_SRC) $(TOP_MODEL_C) \
	    >> $(GATE_SIM_DIR)/build.log 2>&1 \
	  || { tail -40 $(GATE_SIM_DIR)/build.log; echo "gate-sim: build FAILED"; exit 1; }
	@tail -1 $(GATE_SIM_DIR)/build.log
	@deps=$(GATE_SIM_DIR)/Vtb_top__ver.d; test -f $$deps || { echo "gate-sim: $$deps missing"; exit 1; }; \
	  for netlist in $(GATE_NETLISTS); do grep -q "$$netlist" $$deps \
	    || { echo "gate-sim: $$netlist not read"; rm -f $@; exit 1; }; done; \
	  for file in $(GATE_RTL_OUT); do ! grep -q "$$file" $$deps \
	    || { echo "gate-sim: $$file was read"; rm -f $@; exit 1; }; done; \
	  echo "gate-sim: netlists of $(GATE_UNITS) elaborated, unit RTL not read"

gate-sim: $(GATE_SIM_BIN)
	@/usr/bin/time -f "gate-sim run: %e s, peak %M KB" -o $(GATE_SIM_DIR)/run_time.txt \
	  $(GATE_SIM_BIN) $(VSIM_RUN) +TEST=$(GATE_TEST) $(TOP_$(GATE_TEST)_ARGS) \
	  > $(GATE_SIM_DIR)/$(GATE_TEST).log 2>&1; rc=$$?; cat $(GATE_SIM_DIR)/run_time.txt; \
	  grep -q '^TEST PASSED' $(GATE_SIM_DIR)/$(GATE_TEST).log && [ $$rc -eq 0 ] \
	  && echo "PASS gate-sim $(GATE_TEST)" \
	  || { tail -30 $(GATE_SIM_DIR)/$(GATE_TEST).log; echo "FAIL gate-sim $(GATE_TEST)"; exit 1; }

# =============================================================================
# Reset from X in Icarus
# =============================================================================
# The bench runs with the ignored input fields at zero (base) and unknown
# (x_idle). A third run without reset must report unknown outputs, which
# shows that the checks see them.
# Icarus cannot elaborate the stage RTL, so Yosys writes nwl_stage after proc
# and flatten, with no further optimization, and all twelve stages of the RTL
# top level take this netlist. Icarus has no model of the bit-wise mux cell,
# so it is mapped to gates.
$(GATE_STAGE): $(GATE_STAGE_RTL) dv/gate/gate.mk | gate-tools
	@mkdir -p $(GATE_STAGE_DIR)
	@TMPDIR=/tmp prlimit --as=$(GATE_MEM_LIMIT) yosys -q -l $(GATE_STAGE_DIR)/stage.log -p " \
	  read_liberty -lib $(GATE_MACRO_LIB)/fakeram7_64x28.lib $(GATE_MACRO_LIB)/fakeregfile_32x46.lib; \
	  read_slang -D SYNTHESIS --no-implicit-memories --top nwl_stage $(GATE_STAGE_RTL); \
	  hierarchy -top nwl_stage; proc; flatten; bwmuxmap; opt_clean; \
	  write_verilog -noattr $@.tmp" \
	  || { tail -20 $(GATE_STAGE_DIR)/stage.log; echo "gate-reset: stage netlist FAILED"; exit 1; }
	@mv $@.tmp $@

$(GATE_RESET_VVP): $(GATE_NETLISTS) $(GATE_PORT_CHECKS) $(GATE_STAGE) $(GATE_MACRO_SRC) rtl/nwl_pkg.sv \
                   rtl/nwl_top.sv dv/gate/tb_gate_reset.sv | gate-tools
	@mkdir -p $(GATE_RESET_DIR)
	@cells="$(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v"; \
	  /usr/bin/time -f "gate-reset build: %e s, peak %M KB" prlimit --as=$(GATE_MEM_LIMIT) \
	  iverilog -g2012 -DSYNTHESIS -s tb_gate_reset -o $@ \
	    $$cells $(GATE_MACRO_SRC) rtl/nwl_pkg.sv $(GATE_NETLISTS) $(GATE_STAGE) \
	    rtl/nwl_top.sv dv/gate/tb_gate_reset.sv \
	    > $(GATE_RESET_DIR)/build.log 2>&1 \
	  || { grep -v 'warning\|sorry: ifnone' $(GATE_RESET_DIR)/build.log | tail -30; rm -f $@; \
	       echo "gate-reset: build FAILED"; exit 1; }
	@tail -1 $(GATE_RESET_DIR)/build.log

gate-reset: $(GATE_RESET_VVP)
	@for run in base x_idle; do \
	  /usr/bin/time -f "gate-reset run $$run: %e s, peak %M KB" prlimit --as=$(GATE_MEM_LIMIT) \
	    vvp -n $(GATE_RESET_VVP) +$$run > $(GATE_RESET_DIR)/$$run.log 2>&1; rc=$$?; \
	  grep -E '^(TEST|gate-reset run)' $(GATE_RESET_DIR)/$$run.log; \
	  grep -q '^TEST PASSED' $(GATE_RESET_DIR)/$$run.log && [ $$rc -eq 0 ] \
	  || { grep -m 30 -E 'ERROR|FAIL|error' $(GATE_RESET_DIR)/$$run.log; echo "FAIL gate-reset $$run"; exit 1; }; \
	  done
	@vvp -n $(GATE_RESET_VVP) +reset_cycles=0 > $(GATE_RESET_DIR)/no_reset.log 2>&1; \
	  grep -q '^TEST FAILED' $(GATE_RESET_DIR)/no_reset.log && grep -q 'ERROR cycle 1: o_res_valid is xx' \
	    $(GATE_RESET_DIR)/no_reset.log \
	  || { echo "FAIL gate-reset: without reset the bench did not report unknown outputs"; exit 1; }
	@echo "PASS gate-reset"
