# =============================================================================
# model.mk : Reference model self-test
# =============================================================================

BUILD           ?= build
MODEL_CC        ?= gcc
MODEL_CFLAGS    := -O2 -Wall -Wextra -std=c11
MODEL_VLT_ROOT  := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
MODEL_INCLUDE   := -I$(MODEL_VLT_ROOT)/include/vltstd
MODEL_SRC       := dv/model/nwl_prog.c dv/model/nwl_model.c dv/model/nwl_loader.c \
                   dv/model/nwl_dpi.c dv/model/nwl_check.c dv/model/nwl_rewrite.c \
                   dv/model/nwl_tabledpi.c dv/model/test_model.c
MODEL_HDR       := dv/model/nwl_prog.h dv/model/nwl_model.h dv/model/nwl_check.h \
                   dv/model/nwl_rewrite.h dv/model/nwl_dpi.h sw/nwl_regs.h
MODEL_CASES     := $(wildcard dv/tests/cases/*.nwl dv/tests/cases/*.pkts)

.PHONY: test-model

# svdpi.h comes from the Verilator installation, so a missing Verilator fails the build.
$(BUILD)/model/test_model: $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(BUILD)/model
	@test -f $(MODEL_VLT_ROOT)/include/vltstd/svdpi.h \
	  || { echo "svdpi.h not found, Verilator is needed"; exit 1; }
	$(MODEL_CC) $(MODEL_CFLAGS) $(MODEL_INCLUDE) -o $@ $(MODEL_SRC)

test-model: $(BUILD)/model/test_model $(MODEL_CASES)
	@$(BUILD)/model/test_model > $(BUILD)/model/run.log 2>&1; rc=$$?; \
	  tail -1 $(BUILD)/model/run.log | grep -qx 'TEST PASSED' && [ $$rc -eq 0 ] \
	  && echo "PASS test-model" \
	  || { grep -A1 '^FAIL' $(BUILD)/model/run.log | head -60; \
	       echo "FAIL test-model"; exit 1; }
