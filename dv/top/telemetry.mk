# ============================================================================
# telemetry.mk : top-level cases of raw-event and housekeeping packets
# ============================================================================

# This file is read before test.mk, so names used in rule lines are set here and the
# variables of test.mk appear only in recipes and recursive assignments.
TELEMETRY_CASES        := $(call read_cases,test-top-telemetry)
TELEMETRY_PUBLIC_CASES := $(call top_public_cases,test-top-telemetry)
TELEMETRY_DIR          := $(BUILD)/top/tb_telemetry
TELEMETRY_BINARY       := $(TELEMETRY_DIR)/tb_telemetry
TELEMETRY_PLAIN_BINARY := $(BUILD)/top/tb_telemetry_plain/tb_telemetry_plain
TELEMETRY_HARNESS      := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                          dv/model/brn_model_scrub.cpp dv/model/brn_model_tlm.cpp

# Public access is for the snapshot upsets, the log sources and the activity
# measurement, which samples gate enables and memory selects by name.
test-top-telemetry_TOP     = brn_top
test-top-telemetry_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-telemetry_SOURCES = dv/top/tb_telemetry.cpp $(TELEMETRY_HARNESS)
test-top-telemetry_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

$(eval $(call top_binary,tb_telemetry,public,$(TELEMETRY_HARNESS),names))
$(eval $(call top_binary,tb_telemetry_plain,plain,$(TELEMETRY_HARNESS) verilated_vpi,,tb_telemetry))

$(TELEMETRY_DIR)/test_model_tlm: dv/model/test_model_tlm.cpp $(TELEMETRY_HARNESS) $(wildcard dv/common/*.h dv/model/*.h)
	@mkdir -p $(dir $@)
	g++ -std=gnu++20 -O2 -Wall -Wextra -Idv/common -Idv/model dv/model/test_model_tlm.cpp $(TELEMETRY_HARNESS) -lz -o $@

.PHONY: build-test-top-telemetry test-top-telemetry test-top-telemetry-plain measure-activity-raw

build-test-top-telemetry: $(TELEMETRY_BINARY) $(TELEMETRY_PLAIN_BINARY) $(TELEMETRY_DIR)/test_model_tlm

test-top-telemetry-plain: $(TELEMETRY_PLAIN_BINARY)
	$(call top_run,tb_telemetry_plain,$(TELEMETRY_CASES),test-top-telemetry-plain,)

# The self-test of the raw-event and upload models runs first and leads the log.
test-top-telemetry: build-test-top-telemetry
	@mkdir -p $(TOP_BUILD)/log
	@$(TELEMETRY_DIR)/test_model_tlm > $(TOP_BUILD)/log/model_tlm.log 2>&1; echo $$? > $(TOP_BUILD)/log/model_tlm.rc
	$(call top_run_plain,test-top-telemetry)
	$(call top_run,tb_telemetry,$(TELEMETRY_PUBLIC_CASES),test-top-telemetry,,$(TOP_BUILD)/log/model_tlm $(BUILD)/test/test-top-telemetry-plain)

# Outside make test: activity at 1,000 events/s with raw events and housekeeping on.
# Sampling every gate and select through public access makes the run long.
measure-activity-raw: TEST_TIMEOUT = 3600
measure-activity-raw: build-test-top-telemetry
	$(call top_run,tb_telemetry,measure_activity_raw_1k,measure-activity-raw,+window=$(ACTIVITY_WINDOW) +names=$(TELEMETRY_DIR)/names.txt)

TOP_TESTS += test-top-telemetry
