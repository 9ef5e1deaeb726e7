# ============================================================================
# anom.mk : top-level cases of the anomaly network
# ============================================================================

# The fragments of dv/top are read in name order, so this one comes before model.mk,
# which defines top_binary, and reads it first.
include dv/top/model.mk

ANOM_TOP_CASES    := $(call read_cases,test-top-anom)
ANOM_PUBLIC_CASES := $(call top_public_cases,test-top-anom)
ANOM_DIR          := $(BUILD)/top/tb_anom
ANOM_BINARY       := $(ANOM_DIR)/tb_anom
ANOM_PLAIN_BINARY := $(BUILD)/top/tb_anom_plain/tb_anom_plain
ANOM_HARNESS      := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                     dv/model/brn_model_scrub.cpp dv/model/brn_model_tlm.cpp
ANOM_ONNX         := $(ANOM_DIR)/onnx_cases.txt
ANOM_PLUSARGS      = +names=$(ANOM_DIR)/names.txt +dump=$(abspath $(ANOM_ONNX)) +python=$(abspath $(PYTHON)) \
                     +onnx_script=$(abspath dv/top/anom_onnx_check.py)

# Public access is for the memory upsets, the link timing and the reload requests.
test-top-anom_TOP     = brn_top
test-top-anom_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-anom_SOURCES = dv/top/tb_anom.cpp $(ANOM_HARNESS)
test-top-anom_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

$(eval $(call top_binary,tb_anom,public,$(ANOM_HARNESS),names))
$(eval $(call top_binary,tb_anom_plain,plain,$(ANOM_HARNESS) verilated_vpi,,tb_anom))

.PHONY: build-test-top-anom test-top-anom test-top-anom-plain

build-test-top-anom: $(ANOM_BINARY) $(ANOM_PLAIN_BINARY)

# onnx_cross_check runs the script itself with the venv's interpreter, so a missing
# onnxruntime fails that case.
test-top-anom-plain: $(ANOM_PLAIN_BINARY) | $(VENV)/.installed
	$(call top_run,tb_anom_plain,$(ANOM_TOP_CASES),test-top-anom-plain,$(ANOM_PLUSARGS))

test-top-anom: build-test-top-anom | $(VENV)/.installed
	$(call top_run_plain,test-top-anom)
	$(call top_run,tb_anom,$(ANOM_PUBLIC_CASES),test-top-anom,$(ANOM_PLUSARGS),$(BUILD)/test/test-top-anom-plain)

TOP_TESTS += test-top-anom
