# =============================================================================
# scapy.mk : Scapy stimulus and header map check against the model
# =============================================================================

BUILD          ?= build
SCAPY_CC       ?= gcc
SCAPY_CFLAGS   := -O2 -Wall -Wextra -std=c11
SCAPY_VERSION  := 2.8.0
SCAPY_VENV     := $(BUILD)/venv
SCAPY_OUT      := $(BUILD)/scapy
SCAPY_VLT_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
SCAPY_INCLUDE  := -I$(SCAPY_VLT_ROOT)/include/vltstd
SCAPY_SRC      := dv/model/nwl_prog.c dv/model/nwl_model.c dv/model/nwl_loader.c \
                  dv/model/nwl_dpi.c dv/model/nwl_pcap.c dv/model/test_pcap.c \
                  dv/model/test_check.c dv/model/test_dpi.c
SCAPY_HDR      := dv/model/nwl_prog.h dv/model/nwl_model.h dv/model/nwl_dpi.h dv/model/nwl_check.h \
                  dv/model/nwl_rewrite.h dv/model/test_check.h \
                  dv/model/test_dpi.h sw/nwl_regs.h
SCAPY_SETS     := $(SCAPY_OUT)/simple.pcap $(SCAPY_OUT)/simple.offsets \
                  $(SCAPY_OUT)/tunnel12.pcap $(SCAPY_OUT)/tunnel12.offsets \
                  $(SCAPY_OUT)/std.pcap $(SCAPY_OUT)/std.offsets $(SCAPY_OUT)/std.endings \
                  $(SCAPY_OUT)/csum.pcap $(SCAPY_OUT)/csum.offsets $(SCAPY_OUT)/csum.endings \
                  $(foreach s,mpls mpls64 mpls65,$(addprefix $(SCAPY_OUT)/$(s).,pcap offsets endings))

.PHONY: test-scapy

# A failed install fails the target, so the check never passes without Scapy
$(SCAPY_VENV)/scapy-$(SCAPY_VERSION).stamp:
	@mkdir -p $(BUILD)
	@{ python3 -m venv $(SCAPY_VENV) \
	   && $(SCAPY_VENV)/bin/pip install --quiet scapy==$(SCAPY_VERSION); } \
	  > $(BUILD)/scapy-install.log 2>&1 \
	  || { tail -20 $(BUILD)/scapy-install.log; echo "scapy $(SCAPY_VERSION) install failed"; \
	       echo "FAIL test-scapy"; exit 1; }
	@touch $@

# One run of each script writes its sets
$(SCAPY_OUT)/simple.pcap: dv/scapy/gen_std.py dv/scapy/nwl_fields.py \
  $(SCAPY_VENV)/scapy-$(SCAPY_VERSION).stamp
	@mkdir -p $(SCAPY_OUT)
	@$(SCAPY_VENV)/bin/python dv/scapy/gen_std.py $(SCAPY_OUT) > $(SCAPY_OUT)/gen.log 2>&1 \
	  || { rm -f $(filter-out $(SCAPY_OUT)/std.% $(SCAPY_OUT)/csum.% $(SCAPY_OUT)/mpls%,$(SCAPY_SETS)); \
	       tail -20 $(SCAPY_OUT)/gen.log; \
	       echo "FAIL test-scapy"; exit 1; }

$(SCAPY_OUT)/std.pcap: dv/scapy/gen_mix.py dv/scapy/nwl_fields.py \
  $(SCAPY_VENV)/scapy-$(SCAPY_VERSION).stamp
	@mkdir -p $(SCAPY_OUT)
	@$(SCAPY_VENV)/bin/python dv/scapy/gen_mix.py $(SCAPY_OUT) > $(SCAPY_OUT)/gen_mix.log 2>&1 \
	  || { rm -f $(SCAPY_OUT)/std.* $(SCAPY_OUT)/csum.* $(SCAPY_OUT)/mpls*; \
	       tail -20 $(SCAPY_OUT)/gen_mix.log; \
	       echo "FAIL test-scapy"; exit 1; }

$(filter-out $(SCAPY_OUT)/std.pcap,$(filter $(SCAPY_OUT)/std.% $(SCAPY_OUT)/csum.% \
  $(SCAPY_OUT)/mpls%,$(SCAPY_SETS))): $(SCAPY_OUT)/std.pcap
	@test -f $@ || { echo "$@ was not written"; echo "FAIL test-scapy"; exit 1; }

$(filter-out $(SCAPY_OUT)/simple.pcap $(SCAPY_OUT)/std.% $(SCAPY_OUT)/csum.% \
  $(SCAPY_OUT)/mpls%,$(SCAPY_SETS)): \
  $(SCAPY_OUT)/simple.pcap
	@test -f $@ || { echo "$@ was not written"; echo "FAIL test-scapy"; exit 1; }

$(SCAPY_OUT)/test_pcap: $(SCAPY_SRC) $(SCAPY_HDR)
	@mkdir -p $(SCAPY_OUT)
	@test -f $(SCAPY_VLT_ROOT)/include/vltstd/svdpi.h \
	  || { echo "svdpi.h not found, Verilator is needed"; echo "FAIL test-scapy"; exit 1; }
	$(SCAPY_CC) $(SCAPY_CFLAGS) $(SCAPY_INCLUDE) -o $@ $(SCAPY_SRC) \
	  || { echo "FAIL test-scapy"; exit 1; }

test-scapy: $(SCAPY_OUT)/test_pcap $(SCAPY_SETS) dv/tests/cases/simple.nwl \
            dv/tests/cases/tunnel12.nwl dv/tests/cases/std.nwl
	@$(SCAPY_OUT)/test_pcap dv/tests/cases $(SCAPY_OUT) > $(SCAPY_OUT)/run.log 2>&1; rc=$$?; \
	  tail -1 $(SCAPY_OUT)/run.log | grep -qx 'TEST PASSED' && [ $$rc -eq 0 ] \
	  && echo "PASS test-scapy" \
	  || { grep -E '^(FAIL|nwl_pcap_check_map|nwl_pcap_check_csum|simple|tunnel12|std|csum|reader)' \
	         $(SCAPY_OUT)/run.log \
	         | head -60; echo "FAIL test-scapy"; exit 1; }
