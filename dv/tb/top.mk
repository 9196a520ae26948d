# =============================================================================
# top.mk : Top-level testbench build and test targets
# =============================================================================

TOP_TB_SRC  := $(shell cat rtl/macro/macro.f) dv/tb/nwl_tb_if.sv dv/tb/nwl_tb_pkg.sv dv/tb/nwl_tb_test_pkg.sv dv/tb/tb_top.sv
TOP_MODEL_C := $(filter-out dv/model/test_%.c,$(wildcard dv/model/*.c))
TOP_MODEL_H := $(wildcard dv/model/*.h) sw/nwl_regs.h
TOP_BIN     := $(BUILD)/top/Vtb_top
TOP_CASES   := dv/tests/cases

# Twelve-step tunnel program where present, else the simple program
TOP_PROG    := $(firstword $(wildcard $(TOP_CASES)/tunnel12.nwl) $(TOP_CASES)/simple.nwl)
top_empty   :=
top_space   := $(top_empty) $(top_empty)
top_comma   := ,
TOP_EXC     := $(subst $(top_space),$(top_comma),$(strip $(wildcard $(TOP_CASES)/exc_*.pkts)))

$(TOP_BIN): $(RTL_SRC) $(TOP_TB_SRC) $(TOP_MODEL_C) $(TOP_MODEL_H)
	@mkdir -p $(BUILD)/top
	$(VERILATOR) $(VSIM_BASE) -j $(TOP_NPROC) --top-module tb_top --timescale 1ps/1ps -Mdir $(BUILD)/top $(RTL_SRC) $(TOP_TB_SRC) \
	  $(TOP_MODEL_C) > $(BUILD)/top/build.log 2>&1 \
	  || { tail -40 $(BUILD)/top/build.log; exit 1; }

# =============================================================================
# Tests
# =============================================================================
TOP_BREAK := +nwl_contract_break

TOP_TESTS += linerate64 linerate65 align random_sizes backpressure res_overflow gap_saturate
TOP_TESTS += win_overflow fifth_start open_start wait_timeout orphan break_mix reset_traffic
TOP_TESTS += parse_toggle regs exc cases_simple cases_tunnel12 map scapy_simple scapy_tunnel12

TOP_linerate64_ARGS    := +SEED=1 +PROG=$(TOP_PROG)
TOP_linerate65_ARGS    := +SEED=2 +PROG=$(TOP_PROG)
TOP_align_ARGS         := +SEED=3 +PROG=$(TOP_PROG)
TOP_random_sizes_ARGS  := +SEED=4 +PROG=$(TOP_PROG)
TOP_backpressure_ARGS  := +SEED=5 +PROG=$(TOP_PROG)
TOP_res_overflow_ARGS  := +SEED=6 +PROG=$(TOP_PROG)
TOP_gap_saturate_ARGS  := +SEED=7 +PROG=$(TOP_PROG)
TOP_win_overflow_ARGS  := +SEED=8 +PROG=$(TOP_PROG) $(TOP_BREAK)
TOP_fifth_start_ARGS   := +SEED=9 +PROG=$(TOP_PROG) $(TOP_BREAK)
TOP_open_start_ARGS    := +SEED=10 +PROG=$(TOP_PROG) $(TOP_BREAK)
TOP_wait_timeout_ARGS  := +SEED=11 +PROG=$(TOP_PROG) $(TOP_BREAK)
TOP_orphan_ARGS        := +SEED=12 +PROG=$(TOP_PROG) $(TOP_BREAK)
TOP_break_mix_ARGS     := +SEED=19 +PROG=$(TOP_PROG) $(TOP_BREAK)
TOP_reset_traffic_ARGS := +SEED=13 +PROG=$(TOP_PROG)
TOP_parse_toggle_ARGS  := +SEED=14 +PROG=$(TOP_PROG)
TOP_regs_ARGS          := +SEED=15 +PROG=$(TOP_PROG)
TOP_exc_ARGS           := +SEED=16 +PROG=$(TOP_CASES)/exc.nwl +CASES=$(TOP_EXC)
TOP_cases_simple_ARGS  := +SEED=17 +PROG=$(TOP_CASES)/simple.nwl +CASES=$(TOP_CASES)/simple.pkts
TOP_cases_tunnel12_ARGS := +SEED=18 +PROG=$(TOP_CASES)/tunnel12.nwl \
                           +CASES=$(TOP_CASES)/tunnel12.pkts
TOP_map_ARGS            := +SEED=19 +PROG=$(TOP_CASES)/map.nwl +CASES=$(TOP_CASES)/map.pkts
TOP_scapy_simple_ARGS   := +SEED=20 +PROG=$(TOP_CASES)/simple.nwl \
                           +PCAP=$(SCAPY_OUT)/simple.pcap +OFFSETS=$(SCAPY_OUT)/simple.offsets
TOP_scapy_tunnel12_ARGS := +SEED=21 +PROG=$(TOP_CASES)/tunnel12.nwl \
                           +PCAP=$(SCAPY_OUT)/tunnel12.pcap +OFFSETS=$(SCAPY_OUT)/tunnel12.offsets

# Scapy writes the packets of these tests
top-scapy_simple top-scapy_tunnel12: $(SCAPY_SETS)

define top_rules
top-$(1): $(TOP_BIN)
	@$(TOP_BIN) $(VSIM_RUN) +TEST=$(1) $$(TOP_$(1)_ARGS) > $(BUILD)/top/$(1).log 2>&1; rc=$$$$?; \
	  grep -q '^TEST PASSED' $(BUILD)/top/$(1).log && [ $$$$rc -eq 0 ] \
	  && echo "PASS top-$(1)" || { tail -30 $(BUILD)/top/$(1).log; echo "FAIL top-$(1)"; exit 1; }
endef
$(foreach t,$(TOP_TESTS),$(eval $(call top_rules,$(t))))

top: $(addprefix top-,$(TOP_TESTS))
