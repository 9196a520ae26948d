# =============================================================================
# top.mk : Top-level testbench build and test targets
# =============================================================================

RAND_GEN_SRC := dv/model/nwl_randprog.c
TOP_TB_SRC  := $(shell cat rtl/macro/macro.f) dv/tb/nwl_tb_if.sv dv/tb/nwl_tb_regs_pkg.sv dv/tb/nwl_tb_pkg.sv
TOP_TB_SRC  += dv/tb/nwl_tb_clock.sv dv/tb/nwl_tb_test_pkg.sv dv/tb/nwl_tb_commit_pkg.sv
TOP_TB_SRC  += dv/tb/nwl_tb_ecc_pkg.sv dv/tb/nwl_tb_drop_pkg.sv dv/tb/nwl_tb_spec_pkg.sv
TOP_TB_SRC  += dv/tb/tb_top.sv
TOP_TB_SRC  += dv/tb/nwl_cover.sv
TOP_MODEL_C := $(filter-out dv/model/test_%.c $(RAND_GEN_SRC),$(wildcard dv/model/*.c))
TOP_MODEL_H := $(wildcard dv/model/*.h) sw/nwl_regs.h
TOP_BIN     := $(BUILD)/top/Vtb_top
TOP_CASES   := dv/tests/cases

# Twelve-step tunnel program where present, else the simple program
TOP_PROG    := $(firstword $(wildcard $(TOP_CASES)/tunnel12.nwl) $(TOP_CASES)/simple.nwl)
top_empty   :=
top_space   := $(top_empty) $(top_empty)
top_comma   := ,
TOP_EXC     := $(subst $(top_space),$(top_comma),$(strip $(wildcard $(TOP_CASES)/exc_*.pkts)))
TOP_STD     := $(subst $(top_space),$(top_comma),$(strip $(wildcard $(TOP_CASES)/std*.pkts)))

# Built without the DFG pass, as are the unit models, so that the model
# headers stay the same on most one-line RTL changes and a mutant build
# recompiles only the few C++ files the fault touches
TOP_VFLAGS  := -fno-dfg

$(TOP_BIN): $(RTL_SRC) $(TOP_TB_SRC) $(TOP_MODEL_C) $(TOP_MODEL_H)
	@mkdir -p $(BUILD)/top
	@{ $(call vsim_model,$(BUILD)/top,tb_top,$(TOP_NPROC),$(TOP_VFLAGS) --timescale 1ps/1ps $(RTL_SRC) $(TOP_TB_SRC) $(TOP_MODEL_C)); } \
	  > $(BUILD)/top/build.log 2>&1 \
	  || { tail -40 $(BUILD)/top/build.log; echo "FAIL build top"; exit 1; }

# =============================================================================
# Tests
# =============================================================================
TOP_BREAK := +nwl_contract_break

TOP_TESTS += linerate64 linerate65 align random_sizes backpressure res_overflow gap_saturate
TOP_TESTS += win_overflow fifth_start open_start wait_timeout orphan break_mix reset_traffic
TOP_TESTS += parse_toggle regs exc cases_simple cases_tunnel12 map scapy_simple scapy_tunnel12
TOP_TESTS += cases_std linerate64_std linerate65_std
TOP_TESTS += scapy_std
TOP_TESTS += random_prog_1 random_prog_2 random_prog_3 random_prog_4 random_prog_5
TOP_TESTS += contract_burst contract_burst_std random_prog_bp random_prog_bp_2 reset_bp prog_swap
TOP_TESTS += contract_toggle reset_burst contract_bp
TOP_TESTS += contract_queue_limit
TOP_TESTS += inflight_exc
TOP_TESTS += tunnel12_bp random_deep_bp resume_rate
TOP_TESTS += commit_random64 commit_random65 commit_random_long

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
TOP_cases_std_ARGS      := +SEED=40 +PROG=$(TOP_CASES)/std.nwl +CASES=$(TOP_STD)
TOP_linerate64_std_ARGS := +SEED=41 +PROG=$(TOP_CASES)/std.nwl
TOP_linerate65_std_ARGS := +SEED=42 +PROG=$(TOP_CASES)/std.nwl
TOP_scapy_std_ARGS      := +SEED=50 +PROG=$(TOP_CASES)/std.nwl \
                           +PCAP=$(SCAPY_OUT)/std.pcap +OFFSETS=$(SCAPY_OUT)/std.offsets
TOP_contract_burst_ARGS     := +SEED=51 +PROG=$(TOP_PROG)
TOP_contract_burst_std_ARGS := +SEED=52 +PROG=$(TOP_CASES)/std.nwl
TOP_contract_toggle_ARGS    := +SEED=55 +PROG=$(TOP_PROG)
TOP_reset_bp_ARGS           := +SEED=53 +PROG=$(TOP_PROG)
TOP_prog_swap_ARGS          := +SEED=54 +PROG=$(TOP_PROG) +PROG2=$(TOP_CASES)/std.nwl
TOP_reset_burst_ARGS        := +SEED=56 +PROG=$(TOP_PROG)
TOP_contract_bp_ARGS        := +SEED=57 +PROG=$(TOP_PROG)
TOP_contract_queue_limit_ARGS := +SEED=75 +PROG=$(TOP_PROG)
TOP_inflight_exc_ARGS       := +SEED=58 +PROG=$(TOP_PROG)
TOP_tunnel12_bp_ARGS        := +SEED=58 +PROG=$(TOP_CASES)/tunnel12.nwl \
                               +CASES=$(TOP_CASES)/tunnel12.pkts
TOP_resume_rate_ARGS        := +SEED=59 +PROG=$(TOP_PROG)

# Random commits and reverts under line-rate traffic, tunnel program
TOP_commit_random64_ARGS    := +SEED=60 +PROG=$(TOP_CASES)/tunnel12.nwl
TOP_commit_random65_ARGS    := +SEED=61 +PROG=$(TOP_CASES)/tunnel12.nwl
TOP_commit_random_long_ARGS := +SEED=62 +PROG=$(TOP_CASES)/tunnel12.nwl

# Window FIFO drops under commits and reverts, a program in each bank
TOP_TESTS += win_overflow_commit
TOP_win_overflow_commit_ARGS := +SEED=64 +PROG=$(TOP_CASES)/tunnel12.nwl \
                                +PROG2=$(TOP_CASES)/std.nwl $(TOP_BREAK)

# Window FIFO drops checked window by window: every segment and write lane,
# output backpressure, strobes in the beats of drops and a long mixed run
TOP_TESTS += wdrop_lanes wdrop_bp wdrop_commit wdrop_long
TOP_wdrop_lanes_ARGS  := +SEED=401 +PROG=$(TOP_CASES)/tunnel12.nwl $(TOP_BREAK)
TOP_wdrop_bp_ARGS     := +SEED=402 +PROG=$(TOP_CASES)/tunnel12.nwl $(TOP_BREAK)
TOP_wdrop_commit_ARGS := +SEED=403 +PROG=$(TOP_CASES)/tunnel12.nwl \
                         +PROG2=$(TOP_CASES)/std.nwl $(TOP_BREAK)
TOP_wdrop_long_ARGS   := +SEED=404 +PROG=$(TOP_CASES)/tunnel12.nwl \
                         +PROG2=$(TOP_CASES)/std.nwl $(TOP_BREAK)

# Step rules at their edges, byte strobes of the strobe, command and clear
# registers, a window of exactly four segments cut by a start, contract
# breaks that meet, and three microcode flips in one chunk
TOP_TESTS += cases_spec regs_strobe long_cut break_edges ecc_triple
TOP_cases_spec_ARGS  := +SEED=80 +PROG=$(TOP_CASES)/spec.nwl +CASES=$(TOP_CASES)/spec.pkts
TOP_regs_strobe_ARGS := +SEED=81 +PROG=$(TOP_PROG)
TOP_long_cut_ARGS    := +SEED=82 +PROG=$(TOP_CASES)/spec.nwl $(TOP_BREAK)
TOP_break_edges_ARGS := +SEED=84 +PROG=$(TOP_PROG) $(TOP_BREAK)
TOP_ecc_triple_ARGS  := +SEED=83 +PROG=$(TOP_CASES)/ecc12.nwl

# APB transfers set up in a reset cycle, followed by another or the last one,
# and microcode CMD writes completing in the first reset cycle
TOP_TESTS += apb_reset_setup
TOP_apb_reset_setup_ARGS := +SEED=85 +PROG=$(TOP_PROG)
# Microcode and transition reads of the shadow bank set up in the first cycle
# after resets of one to three cycles, with no program loaded
TOP_TESTS += apb_reset_cmd_read
TOP_apb_reset_cmd_read_ARGS := +SEED=86

# Scapy writes the packets of these tests
top-scapy_simple top-scapy_tunnel12 top-scapy_std: $(SCAPY_SETS)

# Random programs: test N runs seed RAND_SEED_N, program and packets from the same seed.
# The seeds are taken from 60 to 99 so that together they raise every exception kind.
RAND_DIR      := $(BUILD)/rand
RAND_GEN      := $(BUILD)/model/nwl_randprog
RAND_PACKETS  := 3000
RAND_SEED_1   := 63
RAND_SEED_2   := 81
RAND_SEED_3   := 88
RAND_SEED_4   := 94
RAND_SEED_5   := 99
rand_args      = +SEED=$(1) +PROG=$(RAND_DIR)/prog$(1).nwl +PACKETS=$(2) +DUMP=$(3)

define rand_rules
TOP_random_prog_$(1)_ARGS := $$(call rand_args,$$(RAND_SEED_$(1)),$$(RAND_PACKETS),$$(RAND_DIR)/random_prog_$(1).pkts)
top-random_prog_$(1): $$(RAND_DIR)/prog$$(RAND_SEED_$(1)).nwl
coverage: $$(RAND_DIR)/prog$$(RAND_SEED_$(1)).nwl
endef
$(foreach n,1 2 3 4 5,$(eval $(call rand_rules,$(n))))

# Header checksum: directed cases, the standard program's cases, Scapy's
# checksum set and a random program with csum_en on some words
TOP_TESTS += cases_csum cases_std_csum scapy_csum random_csum
RAND_SEED_CSUM := 174
TOP_cases_csum_ARGS     := +SEED=70 +PROG=$(TOP_CASES)/csum.nwl +CASES=$(TOP_CASES)/csum.pkts
TOP_cases_std_csum_ARGS := +SEED=71 +PROG=$(TOP_CASES)/std.nwl +CASES=$(TOP_CASES)/std_csum.pkts
TOP_scapy_csum_ARGS     := +SEED=72 +PROG=$(TOP_CASES)/std.nwl \
                           +PCAP=$(SCAPY_OUT)/csum.pcap +OFFSETS=$(SCAPY_OUT)/csum.offsets
TOP_random_csum_ARGS    := +SEED=$(RAND_SEED_CSUM) +PROG=$(RAND_DIR)/csum$(RAND_SEED_CSUM).nwl \
                           +PACKETS=$(RAND_PACKETS) +DUMP=$(RAND_DIR)/random_csum.pkts +CSUM_FIX=1
top-scapy_csum: $(SCAPY_SETS)
top-random_csum: $(RAND_DIR)/csum$(RAND_SEED_CSUM).nwl
coverage: $(RAND_DIR)/csum$(RAND_SEED_CSUM).nwl

# Random programs under result backpressure, seeds fixed before the first run
RAND_SEED_BP   := 140
RAND_SEED_BP_2 := 141
TOP_random_prog_bp_ARGS   := +SEED=$(RAND_SEED_BP) +PROG=$(RAND_DIR)/prog$(RAND_SEED_BP).nwl
TOP_random_prog_bp_2_ARGS := +SEED=$(RAND_SEED_BP_2) +PROG=$(RAND_DIR)/prog$(RAND_SEED_BP_2).nwl
top-random_prog_bp: $(RAND_DIR)/prog$(RAND_SEED_BP).nwl
top-random_prog_bp_2: $(RAND_DIR)/prog$(RAND_SEED_BP_2).nwl
coverage: $(RAND_DIR)/prog$(RAND_SEED_BP).nwl $(RAND_DIR)/prog$(RAND_SEED_BP_2).nwl

# Deep random program under result backpressure, most packets enter step 11
RAND_SEED_DEEP := 153
TOP_random_deep_bp_ARGS := +SEED=$(RAND_SEED_DEEP) +PROG=$(RAND_DIR)/deep$(RAND_SEED_DEEP).nwl
top-random_deep_bp: $(RAND_DIR)/deep$(RAND_SEED_DEEP).nwl
coverage: $(RAND_DIR)/deep$(RAND_SEED_DEEP).nwl

# Test NAME on the top-level build of TEST_BUILD (Makefile, test_run)
TOP_TEST_BIN := $(if $(filter coverage,$(TEST_BUILD)),$(COV_TOP_BIN),$(TOP_BIN))

define top_rules
top-$(1): $(TOP_TEST_BIN)
	@$$(call test_run,top-$(1),$(TOP_TEST_BIN),+TEST=$(1) $$(TOP_$(1)_ARGS),$(BUILD)/top/$(1).log)
endef
$(foreach t,$(TOP_TESTS),$(eval $(call top_rules,$(t))))

top: $(addprefix top-,$(TOP_TESTS))

# =============================================================================
# Random program generator and sweep
# =============================================================================
$(RAND_GEN): $(RAND_GEN_SRC) dv/model/nwl_prog.c dv/model/nwl_model.c $(TOP_MODEL_H)
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(RAND_GEN_SRC) dv/model/nwl_prog.c dv/model/nwl_model.c

# Every program is committed, so it must pass the check
$(RAND_DIR)/prog%.nwl: $(RAND_GEN)
	@mkdir -p $(RAND_DIR)
	$(RAND_GEN) --checked $* $@

$(RAND_DIR)/deep%.nwl: $(RAND_GEN)
	@mkdir -p $(RAND_DIR)
	$(RAND_GEN) --deep --checked $* $@

$(RAND_DIR)/csum%.nwl: $(RAND_GEN)
	@mkdir -p $(RAND_DIR)
	$(RAND_GEN) --checked --csum $* $@

# Outside CI: make sweep-random SEEDS="100 101 102" SWEEP_PACKETS=10000.
# Each failing seed leaves its program and failing packets in SWEEP_DIR.
SEEDS         ?= $(shell seq 100 129)
SWEEP_PACKETS ?= 10000
SWEEP_DIR     := $(BUILD)/sweep

sweep-seed-%: $(TOP_BIN) $(RAND_DIR)/prog%.nwl
	@mkdir -p $(SWEEP_DIR)
	@log=$(SWEEP_DIR)/seed$*.log; dump=$(SWEEP_DIR)/seed$*.pkts; \
	  $(TOP_BIN) $(VSIM_RUN) +TEST=random_prog $(call rand_args,$*,$(SWEEP_PACKETS),$$dump) \
	  > $$log 2>&1; rc=$$?; \
	  if grep -q '^TEST PASSED' $$log && [ $$rc -eq 0 ]; then echo "PASS seed $*" > $(SWEEP_DIR)/seed$*.result; \
	  else echo "FAIL seed $*" > $(SWEEP_DIR)/seed$*.result; \
	    cp $(RAND_DIR)/prog$*.nwl $(SWEEP_DIR)/seed$*.nwl; \
	    grep -oE '^ERROR cycle [0-9]+: seq [0-9]+ ' $$log | awk '{print $$5}' | sort -un \
	      > $(SWEEP_DIR)/seed$*.seqs; \
	    awk 'NR == FNR { bad[$$1] = 1; next } /^# seq / { keep = ($$3 in bad) } keep' \
	      $(SWEEP_DIR)/seed$*.seqs $$dump > $(SWEEP_DIR)/seed$*_fail.pkts; \
	  fi; cat $(SWEEP_DIR)/seed$*.result

sweep-random: $(addprefix sweep-seed-,$(SEEDS))
	@cd $(SWEEP_DIR) && grep -h . $(addsuffix .result,$(addprefix seed,$(SEEDS))) \
	  | awk '/^PASS/ { pass++ } /^FAIL/ { fail++; seeds = seeds " " $$3 } \
	    END { printf "sweep: %d seeds passed, %d failed%s\n", pass, fail, fail ? ", failing seeds:" seeds : ""; \
	          exit fail != 0 }'

.PHONY: sweep-random
.PRECIOUS: $(RAND_DIR)/prog%.nwl $(RAND_DIR)/deep%.nwl $(RAND_DIR)/csum%.nwl

# Outside CI: make reseed-wdrop_bp RESEED="411 412" runs a top-level test
# with other seeds and its other arguments unchanged. The log and any packet
# dump of each seed go to RESEED_DIR.
RESEED     ?= 1
RESEED_DIR := $(BUILD)/reseed

define reseed_rules
reseed-$(1): $(TOP_BIN) $(filter $(RAND_DIR)/%.nwl,$(subst =, ,$(TOP_$(1)_ARGS)))
	@mkdir -p $(RESEED_DIR); fail=0; \
	  for seed in $$(RESEED); do base=$(RESEED_DIR)/$(1)_$$$$seed; \
	    $(TOP_BIN) $(VSIM_RUN) +TEST=$(1) +SEED=$$$$seed \
	      $(patsubst +DUMP=%,+DUMP=$$$$base.pkts,$(filter-out +SEED=%,$(TOP_$(1)_ARGS))) \
	      > $$$$base.log 2>&1; rc=$$$$?; \
	    if grep -q '^TEST PASSED' $$$$base.log && [ $$$$rc -eq 0 ]; then echo "PASS $(1) seed $$$$seed"; \
	    else echo "FAIL $(1) seed $$$$seed"; fail=1; fi; \
	  done; exit $$$$fail
endef

# =============================================================================
# Table replacement: directed tests
# =============================================================================
COMMIT_TESTS := commit_four_starts commit_pending commit_revert_drain commit_check_busy
COMMIT_TESTS += commit_check_race commit_cmd_race commit_pin_local commit_refusals
COMMIT_TESTS += commit_rule_reach commit_rule_extract commit_rule_copy commit_rule_key
COMMIT_TESTS += commit_rule_opcode commit_rule_source commit_rule_action commit_copy63
COMMIT_TESTS += commit_access_bank commit_ready_low commit_reset_drain commit_reset_check
COMMIT_TESTS += commit_irq commit_cmd_busy commit_lag_write
TOP_TESTS    += $(COMMIT_TESTS)

# Two programs for the two banks, and the rule programs with the first
# failure each must report: rule, step and index
commit_args = +SEED=$(1) +PROG=$(TOP_CASES)/tunnel12.nwl +PROG2=$(TOP_CASES)/std.nwl
rule_args   = +SEED=$(1) +PROG=$(TOP_CASES)/commit_$(2).nwl +RULE=$(3) +STEP=$(4) +INDEX=$(5)

TOP_commit_four_starts_ARGS  := $(call commit_args,201)
TOP_commit_pending_ARGS      := $(call commit_args,202)
TOP_commit_revert_drain_ARGS := $(call commit_args,203)
TOP_commit_check_busy_ARGS   := $(call commit_args,204)
TOP_commit_check_race_ARGS   := $(call commit_args,205)
TOP_commit_cmd_race_ARGS     := $(call commit_args,206)
TOP_commit_pin_local_ARGS    := $(call commit_args,207)
TOP_commit_refusals_ARGS     := $(call commit_args,208)
TOP_commit_rule_reach_ARGS   := $(call rule_args,209,reach,1,1,5)
TOP_commit_rule_extract_ARGS := $(call rule_args,210,extract,2,1,2)
TOP_commit_rule_copy_ARGS    := $(call rule_args,211,copy,3,1,2)
TOP_commit_rule_key_ARGS     := $(call rule_args,212,key,4,1,2)
TOP_commit_rule_opcode_ARGS  := $(call rule_args,213,opcode,5,1,2)
TOP_commit_rule_source_ARGS  := $(call rule_args,214,source,6,1,2)
TOP_commit_rule_action_ARGS  := $(call rule_args,215,action,7,1,3)
TOP_commit_copy63_ARGS       := $(call rule_args,216,copy63,0,0,0)
TOP_commit_access_bank_ARGS  := $(call commit_args,217)
TOP_commit_ready_low_ARGS    := $(call commit_args,218)
TOP_commit_reset_drain_ARGS  := $(call commit_args,219)
TOP_commit_reset_check_ARGS  := $(call commit_args,220)
TOP_commit_irq_ARGS          := $(call commit_args,221)
TOP_commit_cmd_busy_ARGS     := $(call commit_args,222)
TOP_commit_lag_write_ARGS    := $(call commit_args,223)

$(foreach t,$(COMMIT_TESTS),$(eval $(call top_rules,$(t))))
top: $(addprefix top-,$(COMMIT_TESTS))

# =============================================================================
# Microcode errors: bit flips under line-rate traffic, CMD reads and checks
# =============================================================================
ECC_TESTS := ecc_single_data ecc_single_code ecc_double_data ecc_double_code
ECC_TESTS += ecc_cmd_read ecc_check
TOP_TESTS += $(ECC_TESTS)

TOP_ecc_single_data_ARGS := +SEED=301 +PROG=$(TOP_CASES)/ecc12.nwl
TOP_ecc_single_code_ARGS := +SEED=302 +PROG=$(TOP_CASES)/ecc12.nwl
TOP_ecc_double_data_ARGS := +SEED=303 +PROG=$(TOP_CASES)/ecc12.nwl
TOP_ecc_double_code_ARGS := +SEED=304 +PROG=$(TOP_CASES)/ecc12.nwl
TOP_ecc_cmd_read_ARGS    := +SEED=305 +PROG=$(TOP_CASES)/ecc12.nwl
TOP_ecc_check_ARGS       := +SEED=306 +PROG=$(TOP_CASES)/ecc12.nwl

$(foreach t,$(ECC_TESTS),$(eval $(call top_rules,$(t))))
top: $(addprefix top-,$(ECC_TESTS))

$(foreach t,$(TOP_TESTS),$(eval $(call reseed_rules,$(t))))
.PHONY: $(addprefix reseed-,$(TOP_TESTS))

# =============================================================================
# Label stacks: random programs with strided fields and CTZ
# =============================================================================
# Test N runs seed RAND_SEED_STRIDE_N, program and packets from the same seed.
# The seeds are the first three from 500 whose programs reach every stride,
# a last gathered bit of 511 and CTZ counts of every range, and whose counted
# sizes raise NO_PROGRESS in the generator's own model run.
RAND_STRIDE_TESTS  := random_stride_1 random_stride_2 random_stride_3
RAND_SEED_STRIDE_1 := 505
RAND_SEED_STRIDE_2 := 513
RAND_SEED_STRIDE_3 := 518
TOP_TESTS          += $(RAND_STRIDE_TESTS)

define stride_rules
TOP_random_stride_$(1)_ARGS := +SEED=$$(RAND_SEED_STRIDE_$(1)) \
  +PROG=$$(RAND_DIR)/stride$$(RAND_SEED_STRIDE_$(1)).nwl +PACKETS=$$(RAND_PACKETS) \
  +DUMP=$$(RAND_DIR)/random_stride_$(1).pkts
top-random_stride_$(1): $$(RAND_DIR)/stride$$(RAND_SEED_STRIDE_$(1)).nwl
coverage: $$(RAND_DIR)/stride$$(RAND_SEED_STRIDE_$(1)).nwl
endef
$(foreach n,1 2 3,$(eval $(call stride_rules,$(n))))

$(RAND_DIR)/stride%.nwl: $(RAND_GEN)
	@mkdir -p $(RAND_DIR)
	$(RAND_GEN) --checked --stride $* $@

.PRECIOUS: $(RAND_DIR)/stride%.nwl
$(foreach t,$(RAND_STRIDE_TESTS),$(eval $(call top_rules,$(t))))
$(foreach t,$(RAND_STRIDE_TESTS),$(eval $(call reseed_rules,$(t))))
top: $(addprefix top-,$(RAND_STRIDE_TESTS))

# =============================================================================
# Label stacks in one step: standard program, directed and line-rate tests
# =============================================================================
# The label tests extend the test class chain, so their package is compiled
# ahead of the testbench top that instantiates it
TOP_TB_SRC := $(patsubst dv/tb/tb_top.sv,dv/tb/nwl_tb_label_pkg.sv dv/tb/tb_top.sv,$(TOP_TB_SRC))
$(TOP_BIN): dv/tb/nwl_tb_label_pkg.sv

LABEL_TESTS := scapy_mpls linerate64_mpls linerate65_mpls cases_lstack cases_lstride
LABEL_TESTS += commit_rule_stride commit_rule_bit512 commit_rule_ctz
TOP_TESTS   += $(LABEL_TESTS)

# Scapy stacks of 1 to 40 labels, and stacks in 64- and 65-byte frames at
# line rate, 20,000 frames from a set of 4,000
TOP_scapy_mpls_ARGS      := +SEED=521 +PROG=$(TOP_CASES)/std.nwl \
                            +PCAP=$(SCAPY_OUT)/mpls.pcap +OFFSETS=$(SCAPY_OUT)/mpls.offsets
TOP_linerate64_mpls_ARGS := +SEED=522 +PROG=$(TOP_CASES)/std.nwl +PACKETS=20000 \
                            +PCAP=$(SCAPY_OUT)/mpls64.pcap +OFFSETS=$(SCAPY_OUT)/mpls64.offsets
TOP_linerate65_mpls_ARGS := +SEED=523 +PROG=$(TOP_CASES)/std.nwl +PACKETS=20000 \
                            +PCAP=$(SCAPY_OUT)/mpls65.pcap +OFFSETS=$(SCAPY_OUT)/mpls65.offsets
top-scapy_mpls top-linerate64_mpls top-linerate65_mpls: $(SCAPY_SETS)

# Directed stacks through the standard program, with the MPLS steps of each
# checked by the test, and strided fields and CTZ at their edges
TOP_cases_lstack_ARGS  := +SEED=524 +PROG=$(TOP_CASES)/std.nwl +CASES=$(TOP_CASES)/lstack.pkts
TOP_cases_lstride_ARGS := +SEED=525 +PROG=$(TOP_CASES)/lstride.nwl \
                          +CASES=$(TOP_CASES)/lstride.pkts

# Rule STRIDE on a disabled field and on a last bit at 512, and CTZ, which
# rule OPCODE now passes
TOP_commit_rule_stride_ARGS    := $(call rule_args,526,stride,9,1,2)
TOP_commit_rule_bit512_ARGS := $(call rule_args,527,bit512,9,1,2)
TOP_commit_rule_ctz_ARGS       := $(call rule_args,528,ctz,0,0,0)

$(foreach t,$(LABEL_TESTS),$(eval $(call top_rules,$(t))))
top: $(addprefix top-,$(LABEL_TESTS))
$(foreach t,$(LABEL_TESTS),$(eval $(call reseed_rules,$(t))))
.PHONY: $(addprefix reseed-,$(LABEL_TESTS))
