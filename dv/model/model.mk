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
                   dv/model/nwl_tabledpi.c dv/model/test_model.c dv/model/test_bank.c \
                   dv/model/nwl_ecc.c dv/model/nwl_eccdpi.c dv/model/test_ecc.c \
                   dv/model/test_context.c dv/model/test_check.c \
                   dv/model/test_dpi.c dv/model/test_stride.c
MODEL_HDR       := dv/model/nwl_prog.h dv/model/nwl_model.h dv/model/nwl_check.h \
                   dv/model/nwl_rewrite.h dv/model/nwl_dpi.h dv/model/test_model.h sw/nwl_regs.h \
                   dv/model/nwl_ecc.h dv/model/test_check.h dv/model/test_dpi.h
MODEL_CASES     := $(wildcard dv/tests/cases/*.nwl dv/tests/cases/*.pkts)
MODEL_RANDPROG  := $(BUILD)/model/gen/nwl_randprog
MODEL_GEN_SEEDS := 63 81 88 94 99 140 141
MODEL_STRIDE_SEEDS := 505 513 518
MODEL_GEN       := $(foreach s,$(MODEL_GEN_SEEDS),$(BUILD)/model/gen/checked$(s).nwl \
                     $(BUILD)/model/gen/room$(s).nwl) \
                   $(BUILD)/model/gen/deep_checked153.nwl $(BUILD)/model/gen/deep_room153.nwl \
                   $(foreach s,$(MODEL_STRIDE_SEEDS),$(BUILD)/model/gen/stride_checked$(s).nwl \
                     $(BUILD)/model/gen/stride_room$(s).nwl)

.PHONY: test-model

# svdpi.h comes from the Verilator installation, so a missing Verilator fails the build.
$(BUILD)/model/test_model: $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(BUILD)/model
	@test -f $(MODEL_VLT_ROOT)/include/vltstd/svdpi.h \
	  || { echo "svdpi.h not found, Verilator is needed"; exit 1; }
	$(MODEL_CC) $(MODEL_CFLAGS) $(MODEL_INCLUDE) -o $@ $(MODEL_SRC)

# The image CRCs are compared with zlib, and the all-ones image is built
# here from the entry widths alone.
MODEL_CRC_CHECK := import sys, zlib; d = sys.argv[1]; \
  lines = open(d + "/crc.list").read().split("\n"); \
  rows = [l.split() for l in lines if l.strip()]; \
  bad = [r[0] for r in rows if zlib.crc32(open(d + "/" + r[0], "rb").read()) != int(r[1], 16)]; \
  e = lambda w: ((1 << w) - 1).to_bytes(48, "little"); \
  ones = zlib.crc32(e(13) * 8 + (e(384) * 16 + e(87) * 32) * 12); \
  ok = len(rows) == 4 and not bad and ones == 0x760C9D36; \
  print("CRC images: %d compared with zlib, mismatches: %s, all-ones 0x%08X" % (len(rows), bad, ones)); \
  sys.exit(0 if ok else 1)

# Generated programs that must pass the table check
$(MODEL_RANDPROG): dv/model/nwl_randprog.c dv/model/nwl_prog.c dv/model/nwl_model.c $(MODEL_HDR)
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ dv/model/nwl_randprog.c dv/model/nwl_prog.c dv/model/nwl_model.c

$(BUILD)/model/gen/checked%.nwl: $(MODEL_RANDPROG)
	@mkdir -p $(dir $@)
	@$(MODEL_RANDPROG) --checked $* $@

$(BUILD)/model/gen/room%.nwl: $(MODEL_RANDPROG)
	@mkdir -p $(dir $@)
	@$(MODEL_RANDPROG) --checked --room $* $@

$(BUILD)/model/gen/deep_checked%.nwl: $(MODEL_RANDPROG)
	@mkdir -p $(dir $@)
	@$(MODEL_RANDPROG) --deep --checked $* $@

$(BUILD)/model/gen/deep_room%.nwl: $(MODEL_RANDPROG)
	@mkdir -p $(dir $@)
	@$(MODEL_RANDPROG) --deep --checked --room $* $@

$(BUILD)/model/gen/stride_checked%.nwl: $(MODEL_RANDPROG)
	@mkdir -p $(dir $@)
	@$(MODEL_RANDPROG) --checked --stride $* $@

$(BUILD)/model/gen/stride_room%.nwl: $(MODEL_RANDPROG)
	@mkdir -p $(dir $@)
	@$(MODEL_RANDPROG) --checked --room --stride $* $@

test-model: $(BUILD)/model/test_model $(MODEL_CASES) $(MODEL_GEN)
	@rm -rf $(BUILD)/model/crc && mkdir -p $(BUILD)/model/crc
	@$(BUILD)/model/test_model $(BUILD)/model/crc $(MODEL_GEN) > $(BUILD)/model/run.log 2>&1; rc=$$?; \
	  python3 -c '$(MODEL_CRC_CHECK)' $(BUILD)/model/crc >> $(BUILD)/model/run.log 2>&1; crc=$$?; \
	  grep -qx 'TEST PASSED' $(BUILD)/model/run.log && [ $$rc -eq 0 ] && [ $$crc -eq 0 ] \
	  && echo "PASS test-model" \
	  || { grep -A1 '^FAIL\|^CRC images\|Error' $(BUILD)/model/run.log | head -60; \
	       echo "FAIL test-model"; exit 1; }
