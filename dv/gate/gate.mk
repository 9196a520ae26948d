# =============================================================================
# gate.mk : Gate-level top-level test and reset from X
# =============================================================================
# make gate-sim     top-level test in Verilator with the unit netlists
# make gate-reset   Icarus from X, control outputs known after reset
# make gate-cells   flop cell models in a register pipeline, in Verilator
#                   and Icarus
# make gate-csum    unit test of nwl_csum on its netlist in Verilator
# make gate-sim gate-reset GATE_FINAL="nwl_cfg nwl_loc"
#                   the same with the final netlists of make pnr for the
#                   units named, read from GATE_PNR_ROOT/<unit>
# They run outside CI. Without GATE_FINAL the unit netlists come from make
# synth, one unit at a time, and are rebuilt when the RTL or the flow setup
# changes. A final netlist is never rebuilt here.

GATE_DIR       := $(BUILD)/gate
GATE_UNITS     := nwl_rx nwl_disp nwl_out nwl_cfg
GATE_PARTS     := nwl_wfifo nwl_rx_capture nwl_loc nwl_ext nwl_csum nwl_ucode nwl_alu
GATE_STEP      := nwl_loc nwl_ext nwl_csum nwl_ucode nwl_alu
GATE_FINAL     ?=
GATE_PNR_ROOT  ?= $(PNR_ROOT)
GATE_TEST      ?= cases_std
GATE_MEM_LIMIT ?= 6000000000
GATE_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MACRO_LIB  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_SEQ_LIB    = $(wildcard $(GATE_MACRO_LIB)/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib)

ifneq ($(filter-out $(GATE_UNITS) $(GATE_PARTS),$(GATE_FINAL)),)
$(error GATE_FINAL takes $(GATE_UNITS) $(GATE_PARTS), not $(filter-out $(GATE_UNITS) $(GATE_PARTS),$(GATE_FINAL)))
endif

# Each set of final netlists builds in its own folder
gate_empty     :=
gate_space     := $(gate_empty) $(gate_empty)
GATE_CONFIG    := $(if $(GATE_FINAL),final-$(subst $(gate_space),-,$(sort $(GATE_FINAL))),synth)
GATE_CFG_DIR   := $(GATE_DIR)/$(GATE_CONFIG)

# =============================================================================
# Netlists and the RTL files they replace
# =============================================================================
# The final netlist of the flow has no physical-only cells (tap, fill,
# decap), but it holds tie cells, clock tree and hold buffers, all of which
# the platform's cell models cover.
# With the window FIFO or the capture block final, nwl_rx is synthesized
# around them as black boxes, and the copy of its netlist without parameter
# overrides on the black boxes is taken, since a final netlist has no
# parameters.
gate_synth_netlist = $(BUILD)/syn/$(1)/results/asap7/$(1)/base/1_2_yosys.v
gate_final_netlist = $(GATE_PNR_ROOT)/$(1)/results/asap7/$(1)/base/6_final.v
GATE_RX_BOX_BUILD  := $(GATE_CFG_DIR)/rx_box
GATE_RX_BOX        := $(GATE_RX_BOX_BUILD)/syn/nwl_rx/netlist_sta.v
GATE_RX_BLOCKS     := $(filter nwl_wfifo nwl_rx_capture,$(GATE_FINAL))
GATE_RX_BOXED      := $(if $(GATE_RX_BLOCKS),$(if $(filter nwl_rx,$(GATE_FINAL)),,1))

gate_netlist = $(strip \
  $(if $(filter $(1),$(GATE_FINAL)),$(call gate_final_netlist,$(1)), \
  $(if $(and $(filter nwl_rx,$(1)),$(GATE_RX_BOXED)),$(GATE_RX_BOX), \
  $(call gate_synth_netlist,$(1)))))

GATE_NET_UNITS := $(GATE_UNITS) $(filter $(GATE_PARTS),$(GATE_FINAL))
GATE_NETLISTS  := $(foreach unit,$(GATE_NET_UNITS),$(call gate_netlist,$(unit)))
GATE_STEP_NETS := $(foreach unit,$(filter $(GATE_STEP),$(GATE_FINAL)),$(call gate_netlist,$(unit)))
GATE_FINAL_NETS := $(foreach unit,$(GATE_FINAL),$(call gate_netlist,$(unit)))

GATE_RTL_nwl_rx    := rtl/nwl_rx_capture.sv rtl/nwl_rx.sv rtl/nwl_rx_contract.sv rtl/nwl_wfifo.sv rtl/nwl_ram_tp.sv
GATE_RTL_nwl_disp  := rtl/nwl_disp.sv
GATE_RTL_nwl_out   := rtl/nwl_out.sv rtl/nwl_ram_tp.sv
GATE_RTL_nwl_cfg   := rtl/nwl_check_crc.sv rtl/nwl_check.sv rtl/nwl_commit.sv rtl/nwl_cnt.sv rtl/nwl_cfg.sv
GATE_RTL_nwl_wfifo := rtl/nwl_wfifo.sv
GATE_RTL_nwl_rx_capture := rtl/nwl_rx_capture.sv
GATE_RTL_nwl_loc   := rtl/nwl_loc.sv
GATE_RTL_nwl_ext   := rtl/nwl_ext.sv
GATE_RTL_nwl_csum  := rtl/nwl_csum.sv
GATE_RTL_nwl_ucode := rtl/nwl_ucode.sv rtl/nwl_secded_enc.sv rtl/nwl_secded_dec.sv rtl/nwl_ram_sp.sv
GATE_RTL_nwl_alu   := rtl/nwl_alu.sv

# The units and the files that only they use give way to the netlists
GATE_RTL_OUT   := $(sort $(foreach unit,$(GATE_NET_UNITS),$(GATE_RTL_$(unit))))
GATE_RTL       := $(filter-out $(GATE_RTL_OUT),$(RTL_SRC))
GATE_STAGE_RTL := $(filter-out rtl/nwl_top.sv $(foreach unit,$(GATE_UNITS),$(GATE_RTL_$(unit))),$(RTL_SRC))
GATE_STAGE_GATE_RTL := $(filter-out $(GATE_RTL_OUT),$(GATE_STAGE_RTL))

# The coverage binds name internal signals of the units, so they stay out
GATE_TB_SRC    := $(filter-out dv/tb/nwl_cover.sv,$(TOP_TB_SRC))
GATE_MACRO_SRC := $(shell cat rtl/macro/macro.f)

# =============================================================================
# Cell models
# =============================================================================
# Verilator 5.052 turns a sequential UDP into processes on the clock that
# write the cell output with a blocking assignment. The language leaves the
# order of such processes open, and Verilator does not keep the process of a
# flop ahead of the one that loads its Q into the next flop. Where a D is
# another flop's Q, directly or through buffers and inverters that Verilator
# folds into the read, the second flop can take the value of the same edge.
# Every flop and latch model of the platform is built on such a UDP, so the
# Verilator build takes these cells from models that Yosys writes from the
# platform's Liberty file, which update the state with a nonblocking
# assignment. The other cells keep the platform's models. The Liberty file
# gives the clock gate cells no function, so they get no model and a netlist
# holding one fails to build. Icarus evaluates the UDPs as primitives and
# keeps the platform's models.
GATE_CELLS      = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_CELL_BUILD := $(GATE_DIR)/cells
GATE_SEQ_MODEL  := $(GATE_CELL_BUILD)/seq_liberty.v
GATE_SIM_CELLS  = $(filter-out $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_%,$(GATE_CELLS)) $(GATE_SEQ_MODEL)
GATE_CELL_CHECK := $(GATE_CELL_BUILD)/cells.ok
GATE_CELL_TB    := dv/gate/tb_gate_cells.sv

GATE_LIST      := $(GATE_CFG_DIR)/netlists.txt
GATE_SIM_DIR   := $(GATE_CFG_DIR)/sim
GATE_SIM_BIN   := $(GATE_SIM_DIR)/Vtb_top
GATE_RESET_DIR := $(GATE_CFG_DIR)/reset
GATE_RESET_VVP := $(GATE_RESET_DIR)/tb_gate_reset.vvp
GATE_STAGE_DIR := $(GATE_CFG_DIR)/stage
GATE_STAGE     := $(GATE_STAGE_DIR)/nwl_stage.v

.PHONY: gate-sim gate-reset gate-cells gate-csum gate-tools gate-force

gate-tools:
	@test -n "$(FLOW_HOME)" && test -d "$(GATE_CELL_DIR)" \
	  || { echo "gate: FLOW_HOME does not hold the ASAP7 cell models"; exit 1; }
	@for tool in $(VERILATOR) iverilog vvp yosys prlimit; do \
	  command -v $$tool > /dev/null || { echo "gate: $$tool not found"; exit 1; }; done

# The list of netlists is rewritten only when it changes, so that the builds
# follow a change of GATE_PNR_ROOT as well as a newer netlist
$(GATE_LIST): gate-force
	@mkdir -p $(GATE_CFG_DIR)
	@printf '%s\n' $(GATE_NETLISTS) | cmp -s - $@ || printf '%s\n' $(GATE_NETLISTS) > $@

# Every flop and latch of the platform's model file, apart from the clock
# gates, must come out of the Liberty file
$(GATE_SEQ_MODEL): $(GATE_SEQ_LIB) dv/gate/gate.mk | gate-tools
	@mkdir -p $(GATE_CELL_BUILD)
	@test "$(words $(GATE_SEQ_LIB))" -eq 1 \
	  || { echo "gate: expected one sequential Liberty file, found '$(GATE_SEQ_LIB)'"; exit 1; }
	@TMPDIR=/tmp yosys -q -l $(GATE_CELL_BUILD)/seq_liberty.log -p " \
	  read_liberty -ignore_miss_func $(GATE_SEQ_LIB); write_verilog -noattr $@.tmp" \
	  || { tail -20 $(GATE_CELL_BUILD)/seq_liberty.log; echo "gate: cell models from Liberty FAILED"; exit 1; }
	@grep -h '^module' $(filter $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_%,$(GATE_CELLS)) \
	  | sed 's/^module *\([A-Za-z0-9_]*\).*/\1/' | grep -v '^ICG' | sort > $(GATE_CELL_BUILD)/seq_platform.txt
	@sed -n 's/^module *\([A-Za-z0-9_]*\).*/\1/p' $@.tmp | sort > $(GATE_CELL_BUILD)/seq_liberty.txt
	@test -s $(GATE_CELL_BUILD)/seq_platform.txt \
	  && diff $(GATE_CELL_BUILD)/seq_platform.txt $(GATE_CELL_BUILD)/seq_liberty.txt \
	  || { echo "gate: the Liberty models do not cover the platform's flops and latches"; exit 1; }
	@mv $@.tmp $@

# The pipeline runs in Verilator with the cells of make gate-sim and in
# Icarus with those of make gate-reset. A third run, in Verilator with the
# platform's flop models, must fail. It shows that the pipeline still meets
# the race that the Liberty models avoid, and it will fail the target once a
# Verilator release orders these processes correctly, when the models can be
# looked at again.
$(GATE_CELL_CHECK): $(GATE_SEQ_MODEL) $(GATE_CELL_TB) dv/gate/gate.mk | gate-tools
	@rm -rf $(GATE_CELL_BUILD)/sim $(GATE_CELL_BUILD)/sim_platform $@
	@$(VERILATOR) $(VSIM_BASE) --top-module tb_gate_cells --timescale 1ps/1ps \
	    $(GATE_SIM_CELLS) $(GATE_CELL_TB) --build -j $(TOP_NPROC) -MAKEFLAGS "$(VSIM_OPT)" \
	    -Mdir $(GATE_CELL_BUILD)/sim > $(GATE_CELL_BUILD)/verilator_build.log 2>&1 \
	  || { tail -20 $(GATE_CELL_BUILD)/verilator_build.log; echo "gate-cells: Verilator build FAILED"; exit 1; }
	@$(GATE_CELL_BUILD)/sim/Vtb_gate_cells $(VSIM_RUN) > $(GATE_CELL_BUILD)/verilator.log 2>&1; \
	  grep -q '^TEST PASSED' $(GATE_CELL_BUILD)/verilator.log \
	  || { grep -m 10 -E 'ERROR|FAIL' $(GATE_CELL_BUILD)/verilator.log; echo "FAIL gate-cells Verilator"; exit 1; }
	@$(VERILATOR) $(VSIM_BASE) --top-module tb_gate_cells --timescale 1ps/1ps \
	    $(GATE_CELLS) $(GATE_CELL_TB) --build -j $(TOP_NPROC) -MAKEFLAGS "$(VSIM_OPT)" \
	    -Mdir $(GATE_CELL_BUILD)/sim_platform > $(GATE_CELL_BUILD)/verilator_platform_build.log 2>&1 \
	  || { tail -20 $(GATE_CELL_BUILD)/verilator_platform_build.log; \
	       echo "gate-cells: Verilator build with the platform's models FAILED"; exit 1; }
	@$(GATE_CELL_BUILD)/sim_platform/Vtb_gate_cells $(VSIM_RUN) > $(GATE_CELL_BUILD)/verilator_platform.log 2>&1; \
	  grep -q '^TEST FAILED' $(GATE_CELL_BUILD)/verilator_platform.log \
	    && grep -q '^ERROR cycle' $(GATE_CELL_BUILD)/verilator_platform.log \
	  || { tail -5 $(GATE_CELL_BUILD)/verilator_platform.log; \
	       echo "FAIL gate-cells: the platform's models passed in Verilator, the pipeline no longer shows their race"; exit 1; }; \
	  grep -m 1 '^checks' $(GATE_CELL_BUILD)/verilator_platform.log \
	    | sed 's/^/gate-cells: Verilator with the platform models failed as it must, /'
	@iverilog -g2012 -s tb_gate_cells -o $(GATE_CELL_BUILD)/tb_gate_cells.vvp $(GATE_CELLS) $(GATE_CELL_TB) \
	    > $(GATE_CELL_BUILD)/icarus_build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GATE_CELL_BUILD)/icarus_build.log | tail -20; echo "gate-cells: Icarus build FAILED"; exit 1; }
	@vvp -n $(GATE_CELL_BUILD)/tb_gate_cells.vvp > $(GATE_CELL_BUILD)/icarus.log 2>&1; \
	  grep -q '^TEST PASSED' $(GATE_CELL_BUILD)/icarus.log \
	  || { grep -m 10 -E 'ERROR|FAIL' $(GATE_CELL_BUILD)/icarus.log; echo "FAIL gate-cells Icarus"; exit 1; }
	@touch $@

gate-cells: $(GATE_CELL_CHECK)
	@echo "PASS gate-cells (Verilator with the Liberty flop models, Icarus with the platform's, Verilator with the platform's failed)"

# =============================================================================
# Unit netlists
# =============================================================================
define gate_synth_rule
$(call gate_synth_netlist,$(1)): $(RTL_SRC) syn/config.mk syn/syn.mk
	$(MAKE) --no-print-directory synth SYN_TOP=$(1)
	@test -s $$@ || { echo "gate: $$@ missing after synthesis"; exit 1; }
endef
$(foreach unit,$(GATE_UNITS) nwl_csum,$(eval $(call gate_synth_rule,$(unit))))

# Synthesis only, since OpenSTA cannot link the black box
$(GATE_RX_BOX): $(RTL_SRC) syn/config.mk syn/syn.mk
	$(MAKE) --no-print-directory synth-part-unit SYN_TOP=nwl_rx SYN_BLACKBOXES="$(GATE_RX_BLOCKS)" \
	  BUILD=$(GATE_RX_BOX_BUILD)
	@test -s $@ || { echo "gate: $@ missing after synthesis"; exit 1; }

# A final netlist must be complete, it is not made here
ifneq ($(GATE_FINAL),)
$(sort $(GATE_FINAL_NETS)):
	@test -s $@ && tail -n 3 $@ | grep -q '^endmodule' \
	  || { echo "gate: final netlist $@ missing or incomplete, run make pnr first"; exit 1; }
endif

# The simulation builds do not warn on width, so the ports of each netlist,
# read by Yosys, are compared with those of its RTL.
GATE_PORT_CHECKS := $(foreach unit,$(GATE_NET_UNITS),$(GATE_CFG_DIR)/ports/$(unit).ok)

define gate_port_rule
$(GATE_CFG_DIR)/ports/$(1).ok: $(call gate_netlist,$(1)) $(GATE_LIST) $(RTL_SRC) | gate-tools
	@mkdir -p $(GATE_CFG_DIR)/ports
	@test -s $$< && tail -n 3 $$< | grep -q '^endmodule' \
	  || { echo "gate: netlist $$< missing or incomplete"; exit 1; }
	@TMPDIR=/tmp yosys -q -p " \
	  read_liberty -lib $(GATE_MACRO_LIB)/fakeram7_64x28.lib $(GATE_MACRO_LIB)/fakeregfile_32x46.lib; \
	  read_slang -D SYNTHESIS --no-implicit-memories --top $(1) $(filter-out rtl/nwl_top.sv,$(RTL_SRC)); \
	  hierarchy -top $(1); tee -q -o $(GATE_CFG_DIR)/ports/$(1).rtl portlist $(1)" \
	  || { echo "gate: port list of $(1) RTL FAILED"; exit 1; }
	@TMPDIR=/tmp yosys -q -p "read_verilog $$<; tee -q -o $(GATE_CFG_DIR)/ports/$(1).net portlist $(1)" \
	  || { echo "gate: port list of the $(1) netlist FAILED"; exit 1; }
	@for side in rtl net; do \
	  grep -E '^(input|output) ' $(GATE_CFG_DIR)/ports/$(1).$$$$side | sort \
	    > $(GATE_CFG_DIR)/ports/$(1).$$$$side.sorted; done
	@test -s $(GATE_CFG_DIR)/ports/$(1).net.sorted \
	  && diff $(GATE_CFG_DIR)/ports/$(1).rtl.sorted $(GATE_CFG_DIR)/ports/$(1).net.sorted \
	  || { echo "gate: ports of the $(1) netlist $$< differ from its RTL"; exit 1; }
	@touch $$@
endef
$(foreach unit,$(sort $(GATE_NET_UNITS) nwl_csum),$(eval $(call gate_port_rule,$(unit))))

# =============================================================================
# Top-level test in Verilator
# =============================================================================
# The list of files that Verilator read is checked, so that a unit RTL file
# cannot stand in for its netlist.
# Verilator copies the logic of every instance, and with the netlist of
# nwl_loc in all 24 steps it stopped at the 6 GB limit. A step unit netlist
# is therefore a hierarchical block, verilated once for all its instances.
GATE_HIER      := $(filter $(GATE_STEP),$(GATE_FINAL))
GATE_HIER_VLT  := $(GATE_SIM_DIR)/hier.vlt
GATE_VERILATE   = $(VERILATOR) $(VSIM_BASE) --top-module tb_top --timescale 1ps/1ps \
                  $(GATE_SIM_CELLS) $(GATE_NETLISTS) $(GATE_RTL) $(GATE_TB_SRC) $(TOP_MODEL_C)
ifeq ($(GATE_HIER),)
GATE_BUILD      = $(GATE_VERILATE) --build -j $(TOP_NPROC) -MAKEFLAGS "$(VSIM_OPT)" -Mdir $(GATE_SIM_DIR)
else
GATE_BUILD      = dv/gate/hier_build.sh $(GATE_SIM_DIR) $(TOP_NPROC) '$(VSIM_OPT)' tb_top -- $(GATE_VERILATE) \
                  $(GATE_HIER_VLT)
endif

$(GATE_SIM_BIN): $(GATE_NETLISTS) $(GATE_LIST) $(GATE_PORT_CHECKS) $(GATE_RTL) $(GATE_TB_SRC) \
                 $(GATE_CELL_CHECK) $(TOP_MODEL_C) $(TOP_MODEL_H) dv/gate/gate.mk dv/gate/hier_build.sh | gate-tools
	@rm -rf $(GATE_SIM_DIR)
	@mkdir -p $(GATE_SIM_DIR)
	@echo "gate-sim: building $(GATE_CONFIG), log in $(GATE_SIM_DIR)/build.log"
	@printf '`verilator_config\n' > $(GATE_HIER_VLT); \
	  for unit in $(GATE_HIER); do printf 'hier_block -module "%s"\n' $$unit >> $(GATE_HIER_VLT); done
	@echo "$(VERILATOR) ... $(GATE_SIM_CELLS) $(GATE_NETLISTS) $(GATE_RTL) $(GATE_TB_SRC)" \
	    > $(GATE_SIM_DIR)/build.log; \
	  /usr/bin/time -f "gate-sim build: %e s, peak %M KB" prlimit --as=$(GATE_MEM_LIMIT) \
	    $(GATE_BUILD) >> $(GATE_SIM_DIR)/build.log 2>&1 \
	  || { tail -40 $(GATE_SIM_DIR)/build.log; echo "gate-sim: build FAILED"; exit 1; }
	@tail -1 $(GATE_SIM_DIR)/build.log
	@deps=$$(find $(GATE_SIM_DIR) -name '*__ver.d'); test -n "$$deps" || { echo "gate-sim: no dependency list"; exit 1; }; \
	  for netlist in $(GATE_NETLISTS); do cat $$deps | grep -q "$$netlist" \
	    || { echo "gate-sim: $$netlist not read"; rm -f $@; exit 1; }; done; \
	  for file in $(GATE_RTL_OUT); do ! cat $$deps | grep -q "$$file" \
	    || { echo "gate-sim: $$file was read"; rm -f $@; exit 1; }; done; \
	  cat $$deps | grep -q "$(GATE_SEQ_MODEL)" && ! cat $$deps | grep -q "asap7sc7p5t_SEQ_" \
	    || { echo "gate-sim: flop models not taken from the Liberty file"; rm -f $@; exit 1; }; \
	  for unit in $(GATE_HIER); do test -n "$$(find $(GATE_SIM_DIR) -name "V$$unit*__ver.d")" \
	    || { echo "gate-sim: no hierarchical block of $$unit"; rm -f $@; exit 1; }; done; \
	  echo "gate-sim: netlists of $(GATE_NET_UNITS) elaborated, unit RTL not read"; \
	  echo "gate-sim: final netlists: $(or $(GATE_FINAL_NETS),none)"

gate-sim: $(GATE_SIM_BIN)
	@/usr/bin/time -f "gate-sim run: %e s, peak %M KB" -o $(GATE_SIM_DIR)/run_time.txt \
	  $(GATE_SIM_BIN) $(VSIM_RUN) +TEST=$(GATE_TEST) $(TOP_$(GATE_TEST)_ARGS) \
	  > $(GATE_SIM_DIR)/$(GATE_TEST).log 2>&1; rc=$$?; cat $(GATE_SIM_DIR)/run_time.txt; \
	  grep -q '^TEST PASSED' $(GATE_SIM_DIR)/$(GATE_TEST).log && [ $$rc -eq 0 ] \
	  && echo "PASS gate-sim $(GATE_TEST) ($(GATE_CONFIG))" \
	  || { tail -30 $(GATE_SIM_DIR)/$(GATE_TEST).log; echo "FAIL gate-sim $(GATE_TEST) ($(GATE_CONFIG))"; exit 1; }

# =============================================================================
# Checksum unit test on its netlist
# =============================================================================
# The unit test of nwl_csum fails on its synthesized netlist when Verilator
# takes the platform's flop models, so it runs here with the cells of make
# gate-sim. The netlist is the final one when GATE_FINAL names nwl_csum.
GATE_CSUM_NET := $(call gate_netlist,nwl_csum)
GATE_CSUM_DIR := $(GATE_CFG_DIR)/csum
GATE_CSUM_BIN := $(GATE_CSUM_DIR)/Vtb_nwl_csum
GATE_CSUM_TB  := rtl/nwl_pkg.sv dv/unit/nwl_tb_unit_pkg.sv dv/unit/csum/tb_nwl_csum.sv

$(GATE_CSUM_BIN): $(GATE_CSUM_NET) $(GATE_LIST) $(GATE_CFG_DIR)/ports/nwl_csum.ok $(GATE_CSUM_TB) \
                  $(GATE_CELL_CHECK) dv/gate/gate.mk | gate-tools
	@rm -rf $(GATE_CSUM_DIR)
	@mkdir -p $(GATE_CSUM_DIR)
	@/usr/bin/time -f "gate-csum build: %e s, peak %M KB" prlimit --as=$(GATE_MEM_LIMIT) \
	  $(VERILATOR) $(VSIM_BASE) $(UNIT_VFLAGS) --top-module tb_nwl_csum --timescale 1ps/1ps \
	    $(GATE_SIM_CELLS) $(GATE_CSUM_NET) $(GATE_CSUM_TB) --build -j $(TOP_NPROC) \
	    -MAKEFLAGS "$(VSIM_OPT)" -Mdir $(GATE_CSUM_DIR) > $(GATE_CSUM_DIR)/build.log 2>&1 \
	  || { tail -20 $(GATE_CSUM_DIR)/build.log; echo "gate-csum: build FAILED"; exit 1; }
	@tail -1 $(GATE_CSUM_DIR)/build.log
	@deps=$$(find $(GATE_CSUM_DIR) -name '*__ver.d'); test -n "$$deps" || { echo "gate-csum: no dependency list"; exit 1; }; \
	  cat $$deps | grep -q "$(GATE_CSUM_NET)" && ! cat $$deps | grep -q "rtl/nwl_csum.sv" \
	    || { echo "gate-csum: netlist not read or RTL read"; rm -f $@; exit 1; }; \
	  cat $$deps | grep -q "$(GATE_SEQ_MODEL)" && ! cat $$deps | grep -q "asap7sc7p5t_SEQ_" \
	    || { echo "gate-csum: flop models not taken from the Liberty file"; rm -f $@; exit 1; }

gate-csum: $(GATE_CSUM_BIN)
	@$(GATE_CSUM_BIN) $(VSIM_RUN) $(UNIT_csum_ARGS) > $(GATE_CSUM_DIR)/run.log 2>&1; rc=$$?; \
	  grep -E '^checks' $(GATE_CSUM_DIR)/run.log; \
	  grep -q '^TEST PASSED' $(GATE_CSUM_DIR)/run.log && [ $$rc -eq 0 ] \
	  && echo "PASS gate-csum ($(GATE_CONFIG), $(GATE_CSUM_NET))" \
	  || { grep -m 10 '^ERROR' $(GATE_CSUM_DIR)/run.log; echo "FAIL gate-csum ($(GATE_CONFIG))"; exit 1; }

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
# Icarus copies every instance, and with the netlist of nwl_loc in all 24
# steps it stopped at the 6 GB limit. Final step unit netlists therefore go
# into stage GATE_STEP_STAGE only. Its netlist is written again as
# nwl_stage_gate, with those units read as black boxes so that it holds no
# logic of its own for them, and nwl_top is written at word level by Yosys
# with that one stage instance retyped. The other eleven stages keep the
# netlist of the RTL.
GATE_STEP_STAGE ?= 0
GATE_STAGE_GATE := $(GATE_STAGE_DIR)/nwl_stage_gate.v
GATE_TOP        := $(GATE_STAGE_DIR)/nwl_top.v
GATE_TOP_NETS   := $(foreach unit,$(GATE_UNITS),$(call gate_netlist,$(unit)))
GATE_RESET_SRC  := $(GATE_STAGE) $(if $(GATE_HIER),$(GATE_STAGE_GATE) $(GATE_TOP),rtl/nwl_top.sv)
GATE_MACRO_READ  = read_liberty -lib $(GATE_MACRO_LIB)/fakeram7_64x28.lib $(GATE_MACRO_LIB)/fakeregfile_32x46.lib

$(GATE_STAGE): $(GATE_STAGE_RTL) dv/gate/gate.mk | gate-tools
	@mkdir -p $(GATE_STAGE_DIR)
	@TMPDIR=/tmp prlimit --as=$(GATE_MEM_LIMIT) yosys -q -l $(GATE_STAGE_DIR)/stage.log -p " \
	  $(GATE_MACRO_READ); \
	  read_slang -D SYNTHESIS --no-implicit-memories --top nwl_stage $(GATE_STAGE_RTL); \
	  hierarchy -top nwl_stage; proc; flatten; bwmuxmap; opt_clean; \
	  write_verilog -noattr $@.tmp" \
	  || { tail -20 $(GATE_STAGE_DIR)/stage.log; echo "gate-reset: stage netlist FAILED"; exit 1; }
	@test "$$(grep -c '^module ' $@.tmp)" -eq 1 && grep -q '^module nwl_stage' $@.tmp \
	  || { echo "gate-reset: stage netlist holds modules other than nwl_stage"; exit 1; }
	@mv $@.tmp $@

$(GATE_STAGE_GATE): $(GATE_STAGE_RTL) $(GATE_STEP_NETS) $(GATE_LIST) dv/gate/gate.mk | gate-tools
	@mkdir -p $(GATE_STAGE_DIR)
	@TMPDIR=/tmp prlimit --as=$(GATE_MEM_LIMIT) yosys -q -l $(GATE_STAGE_DIR)/stage_gate.log -p " \
	  $(GATE_MACRO_READ); \
	  $(foreach netlist,$(GATE_STEP_NETS),read_verilog -lib $(netlist);) \
	  read_slang -D SYNTHESIS --no-implicit-memories --top nwl_stage $(GATE_STAGE_GATE_RTL); \
	  hierarchy -top nwl_stage; proc; flatten; bwmuxmap; opt_clean; rename nwl_stage nwl_stage_gate; \
	  write_verilog -noattr $@.tmp" \
	  || { tail -20 $(GATE_STAGE_DIR)/stage_gate.log; echo "gate-reset: gate stage netlist FAILED"; exit 1; }
	@test "$$(grep -c '^module ' $@.tmp)" -eq 1 && grep -q '^module nwl_stage_gate' $@.tmp \
	  || { echo "gate-reset: gate stage netlist holds modules other than nwl_stage_gate"; exit 1; }
	@for unit in $(GATE_HIER); do grep -q "^ *$$unit " $@.tmp \
	  || { echo "gate-reset: gate stage netlist does not instantiate $$unit"; exit 1; }; done
	@mv $@.tmp $@

$(GATE_TOP): $(GATE_TOP_NETS) $(GATE_STAGE) rtl/nwl_pkg.sv rtl/nwl_top.sv $(GATE_LIST) dv/gate/gate.mk | gate-tools
	@mkdir -p $(GATE_STAGE_DIR)
	@TMPDIR=/tmp prlimit --as=$(GATE_MEM_LIMIT) yosys -q -l $(GATE_STAGE_DIR)/top.log -p " \
	  $(foreach netlist,$(GATE_TOP_NETS) $(GATE_STAGE),read_verilog -lib $(netlist);) \
	  read_slang -D SYNTHESIS --no-implicit-memories --top nwl_top rtl/nwl_pkg.sv rtl/nwl_top.sv; \
	  hierarchy -top nwl_top; proc; bwmuxmap; opt_clean; \
	  chtype -set nwl_stage_gate nwl_top/g_stage?$(GATE_STEP_STAGE)?.u_stage; \
	  write_verilog -noattr $@.tmp" \
	  || { tail -20 $(GATE_STAGE_DIR)/top.log; echo "gate-reset: top netlist FAILED"; exit 1; }
	@test "$$(grep -c '^ *nwl_stage_gate ' $@.tmp)" -eq 1 && test "$$(grep -c '^ *nwl_stage ' $@.tmp)" -eq 11 \
	  || { echo "gate-reset: top netlist does not hold one gate stage and eleven others"; exit 1; }
	@mv $@.tmp $@

$(GATE_RESET_VVP): $(GATE_NETLISTS) $(GATE_LIST) $(GATE_PORT_CHECKS) $(GATE_RESET_SRC) $(GATE_MACRO_SRC) \
                   $(GATE_CELL_CHECK) rtl/nwl_pkg.sv dv/gate/tb_gate_reset.sv | gate-tools
	@mkdir -p $(GATE_RESET_DIR)
	@echo "gate-reset: building $(GATE_CONFIG), final netlists: $(or $(GATE_FINAL_NETS),none)"
	@$(if $(GATE_HIER),echo "gate-reset: $(GATE_HIER) final in stage $(GATE_STEP_STAGE) and RTL netlist in the other stages")
	@/usr/bin/time -f "gate-reset build: %e s, peak %M KB" prlimit --as=$(GATE_MEM_LIMIT) \
	  iverilog -g2012 -DSYNTHESIS -s tb_gate_reset -o $@ \
	    $(GATE_CELLS) $(GATE_MACRO_SRC) rtl/nwl_pkg.sv $(GATE_NETLISTS) $(GATE_RESET_SRC) \
	    dv/gate/tb_gate_reset.sv \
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
	@echo "PASS gate-reset ($(GATE_CONFIG))"
