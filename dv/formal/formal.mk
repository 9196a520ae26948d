# =============================================================================
# formal.mk : SymbiYosys proofs, harness lint and simulation
# =============================================================================
BUILD          ?= build
VERILATOR      ?= verilator
# Three proofs at once on 8 CPUs, one on 2 (the CPUs that nproc reports)
FORMAL_JOBS    ?= $(shell n=$$(nproc); j=$$(( (3 * n + 4) / 8 )); echo $$(( j > 0 ? j : 1 )))
FORMAL_TIMEOUT ?= 900

# Longest first by CPU time, prove and cover tasks together, so that the
# short proofs fill in at the end
FORMAL_PROOFS  := chain front out back back_reset12 join wfifo chain_reset back_reset access cfg stamp \
                  contract lag disp secded

FORMAL_wfifo_SRC := rtl/nwl_pkg.sv dv/formal/fv_nwl_pkg.sv rtl/macro/fakeregfile_32x46.sv rtl/nwl_ram_tp.sv \
                    rtl/nwl_wfifo.sv dv/formal/fv_nwl_reset_first.sv dv/formal/fv_nwl_track_held.sv \
                    dv/formal/fv_nwl_wfifo_ref.sv dv/formal/fv_nwl_wfifo.sv
FORMAL_out_SRC   := rtl/nwl_pkg.sv dv/formal/fv_nwl_pkg.sv rtl/macro/fakeregfile_32x46.sv rtl/nwl_ram_tp.sv \
                    rtl/nwl_out.sv dv/formal/fv_nwl_reset_first.sv dv/formal/fv_nwl_track_held.sv dv/formal/fv_nwl_out.sv
FORMAL_disp_SRC  := rtl/nwl_pkg.sv rtl/nwl_disp.sv dv/formal/fv_nwl_reset_first.sv dv/formal/fv_nwl_disp.sv
NWL_CFG_RTL      := rtl/nwl_check_crc.sv rtl/nwl_check.sv rtl/nwl_commit.sv rtl/nwl_cnt.sv rtl/nwl_cfg.sv
FORMAL_cfg_SRC   := rtl/nwl_pkg.sv $(NWL_CFG_RTL) dv/formal/fv_nwl_reset_first.sv dv/formal/fv_nwl_cfg.sv
FORMAL_contract_SRC := rtl/nwl_pkg.sv rtl/macro/fakeregfile_32x46.sv rtl/nwl_ram_tp.sv rtl/nwl_wfifo.sv rtl/nwl_rx_capture.sv rtl/nwl_rx.sv \
                       dv/formal/fv_nwl_reset_first.sv dv/formal/fv_nwl_contract.sv

# Step datapath, tables and the check CRC, cut to free outputs in the proofs
FORMAL_STEP_SRC  := rtl/macro/fakeram7_64x28.sv rtl/nwl_ram_sp.sv rtl/nwl_secded_enc.sv rtl/nwl_secded_dec.sv \
                    rtl/nwl_ucode.sv rtl/nwl_tcam.sv rtl/nwl_loc.sv \
                    rtl/nwl_ext.sv rtl/nwl_csum.sv rtl/nwl_key.sv rtl/nwl_alu.sv rtl/nwl_step.sv rtl/nwl_stage.sv
FORMAL_RX_SRC    := rtl/macro/fakeregfile_32x46.sv rtl/nwl_ram_tp.sv rtl/nwl_wfifo.sv rtl/nwl_rx_capture.sv rtl/nwl_rx.sv

FORMAL_stamp_SRC    := rtl/nwl_pkg.sv dv/formal/fv_nwl_pkg.sv $(FORMAL_RX_SRC) dv/formal/fv_nwl_reset_first.sv \
                       dv/formal/fv_nwl_track_held.sv dv/formal/fv_nwl_numbering.sv dv/formal/fv_nwl_stamp.sv
FORMAL_chain_SRC    := rtl/nwl_pkg.sv $(FORMAL_STEP_SRC) rtl/nwl_disp.sv dv/formal/fv_nwl_reset_once.sv \
                       dv/formal/fv_nwl_track_held.sv dv/formal/fv_nwl_steps.sv dv/formal/fv_nwl_chain.sv
FORMAL_lag_SRC      := rtl/nwl_pkg.sv $(FORMAL_RX_SRC) rtl/nwl_commit.sv dv/formal/fv_nwl_reset_first.sv \
                       dv/formal/fv_nwl_rx_commit.sv dv/formal/fv_nwl_lag.sv
FORMAL_front_SRC    := rtl/nwl_pkg.sv dv/formal/fv_nwl_pkg.sv $(FORMAL_RX_SRC) rtl/nwl_commit.sv \
                       dv/formal/fv_nwl_reset_first.sv dv/formal/fv_nwl_rx_commit.sv dv/formal/fv_nwl_step_count.sv \
                       dv/formal/fv_nwl_front.sv
FORMAL_back_SRC     := rtl/nwl_pkg.sv dv/formal/fv_nwl_pkg.sv $(FORMAL_STEP_SRC) rtl/nwl_disp.sv \
                       dv/formal/fv_nwl_reset_once.sv dv/formal/fv_nwl_steps.sv dv/formal/fv_nwl_step_count.sv \
                       dv/formal/fv_nwl_back.sv
FORMAL_access_SRC   := rtl/nwl_pkg.sv $(FORMAL_STEP_SRC) rtl/nwl_commit.sv rtl/nwl_check_crc.sv rtl/nwl_check.sv \
                       rtl/nwl_cnt.sv rtl/nwl_cfg.sv dv/formal/fv_nwl_reset_first.sv dv/formal/fv_nwl_access.sv
FORMAL_join_SRC     := rtl/nwl_pkg.sv dv/formal/fv_nwl_pkg.sv dv/formal/fv_nwl_reset_first.sv \
                       dv/formal/fv_nwl_wfifo_ref.sv dv/formal/fv_nwl_numbering.sv dv/formal/fv_nwl_join.sv
FORMAL_secded_SRC   := rtl/nwl_pkg.sv rtl/nwl_secded_enc.sv rtl/nwl_secded_dec.sv dv/formal/fv_nwl_secded.sv

# Two steps with reset free in every cycle, tasks prove_reset and cover_reset
FORMAL_chain_reset_TOP    := chain
FORMAL_chain_reset_SRC    := $(FORMAL_chain_SRC)
FORMAL_chain_reset_PARAMS := -GCHAIN_STEPS=2 -GRESET_ONCE=0
FORMAL_back_reset_TOP     := back
FORMAL_back_reset_SRC     := $(FORMAL_back_SRC)
FORMAL_back_reset_PARAMS  := -GCHAIN_STEPS=2 -GRESET_ONCE=0

# Twelve steps with reset free in every cycle, tasks prove_reset12 and cover_reset12
FORMAL_back_reset12_TOP    := back
FORMAL_back_reset12_SRC    := $(FORMAL_back_SRC)
FORMAL_back_reset12_PARAMS := -GCHAIN_STEPS=12 -GRESET_ONCE=0

FORMAL_SIM_SRC    := rtl/nwl_pkg.sv dv/formal/fv_nwl_pkg.sv dv/formal/tb_fv_nwl_pkg.sv dv/tb/nwl_tb_regs_pkg.sv \
                     rtl/macro/fakeregfile_32x46.sv rtl/nwl_ram_tp.sv rtl/nwl_wfifo.sv rtl/nwl_out.sv rtl/nwl_disp.sv \
                     $(NWL_CFG_RTL) $(FORMAL_STEP_SRC) \
                     dv/formal/fv_nwl_reset_first.sv dv/formal/fv_nwl_wfifo_ref.sv dv/formal/fv_nwl_wfifo.sv \
                     dv/formal/fv_nwl_out.sv dv/formal/fv_nwl_disp.sv dv/formal/fv_nwl_cfg.sv \
                     dv/formal/fv_nwl_access.sv dv/formal/tb_fv_nwl_host.sv dv/formal/tb_fv_nwl.sv
FORMAL_SIM_RX_SRC := rtl/nwl_pkg.sv dv/formal/fv_nwl_pkg.sv dv/formal/tb_fv_nwl_pkg.sv $(FORMAL_RX_SRC) \
                     rtl/nwl_commit.sv dv/formal/fv_nwl_reset_first.sv dv/formal/fv_nwl_rx_commit.sv \
                     dv/formal/fv_nwl_numbering.sv dv/formal/fv_nwl_stamp.sv \
                     dv/formal/fv_nwl_contract.sv dv/formal/fv_nwl_lag.sv dv/formal/tb_fv_nwl_bus.sv \
                     dv/formal/tb_fv_nwl_rx.sv
FORMAL_SIM_SEED  ?= 1

.PHONY: formal formal-lint formal-sim $(addprefix formal-,$(FORMAL_PROOFS))

# =============================================================================
# Proofs, in parallel, summary line last
# =============================================================================
formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) \
	  dv/formal/run_formal.sh $(BUILD)/formal $(FORMAL_PROOFS)

define formal_rules
formal-$(1):
	@FORMAL_JOBS=1 FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) \
	  dv/formal/run_formal.sh $(BUILD)/formal $(1)
endef
$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_rules,$(proof))))

# =============================================================================
# Harness lint, simulation assertions included
# =============================================================================
formal_top = fv_nwl_$(or $(FORMAL_$(1)_TOP),$(1))

formal-lint:
	@$(foreach proof,$(FORMAL_PROOFS), \
	  $(VERILATOR) --lint-only -Wall --timing --top-module $(call formal_top,$(proof)) \
	    $(FORMAL_$(proof)_PARAMS) syn/lint_waivers.vlt dv/formal/lint_waivers.vlt \
	    $(FORMAL_$(proof)_SRC) || exit 1; \
	  slang --top $(call formal_top,$(proof)) $(FORMAL_$(proof)_PARAMS) \
	    $(FORMAL_$(proof)_SRC) > /dev/null || exit 1;) \
	  echo "formal-lint: clean"

# =============================================================================
# Harness simulation with random legal inputs
# =============================================================================
# Two testbenches. Each is verilated into a few compile units, which are
# then compiled by one recursive make that shares two job slots between them.
# The cold constructor code is compiled without optimization, which saves
# about a third of the build, while the evaluation code keeps -O1.
FORMAL_SIM_DIR   := $(BUILD)/formal-sim
FORMAL_SIM_FLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                    --x-assign unique --x-initial unique -CFLAGS -std=gnu++17
FORMAL_SIM_OPT   := OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=
FORMAL_SIM_ARGS  := +verilator+rand+reset+2 +verilator+seed+$(FORMAL_SIM_SEED) +seed=$(FORMAL_SIM_SEED)

# $(call formal_sim_build,DIR,TOP,GROUPS,SOURCES)
define formal_sim_build
$$(FORMAL_SIM_DIR)/$(1)/V$(2): $(4)
	@mkdir -p $$(@D)
	@{ $$(VERILATOR) $$(FORMAL_SIM_FLAGS) --output-groups $(3) --top-module $(2) -Mdir $$(@D) \
	     $(4) \
	   && $$(MAKE) --no-print-directory -C $$(@D) -f V$(2).mk $$(FORMAL_SIM_OPT); } \
	  > $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }
endef
$(eval $(call formal_sim_build,main,tb_fv_nwl,4,$(FORMAL_SIM_SRC)))
$(eval $(call formal_sim_build,rx,tb_fv_nwl_rx,2,$(FORMAL_SIM_RX_SRC)))

formal-sim:
	@$(MAKE) --no-print-directory -j 2 $(FORMAL_SIM_DIR)/main/Vtb_fv_nwl $(FORMAL_SIM_DIR)/rx/Vtb_fv_nwl_rx
	@rc=0; \
	for bench in main/Vtb_fv_nwl rx/Vtb_fv_nwl_rx; do \
	  log=$(FORMAL_SIM_DIR)/$$(dirname $$bench)/run.log; \
	  $(FORMAL_SIM_DIR)/$$bench $(FORMAL_SIM_ARGS) > $$log 2>&1; status=$$?; \
	  if grep -q '^TEST PASSED' $$log && [ $$status -eq 0 ]; then \
	    echo "PASS formal-sim $$(basename $$bench)"; \
	  else \
	    tail -30 $$log; echo "FAIL formal-sim $$(basename $$bench)"; rc=1; \
	  fi; \
	done; \
	if [ $$rc -eq 0 ]; then echo "formal-sim: both benches passed"; \
	else echo "formal-sim: a bench failed"; fi; exit $$rc
