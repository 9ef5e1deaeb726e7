# ============================================================================
# telemetry.mk : top-level cases of raw-event and housekeeping packets
# ============================================================================

# This file is read before test.mk, so names used in rule lines are set here and the
# variables of test.mk appear only in recipes and recursive assignments.
TELEMETRY_CASES   := $(call read_cases,test-top-telemetry)
TELEMETRY_DIR     := $(BUILD)/top/tb_telemetry
TELEMETRY_BINARY  := $(TELEMETRY_DIR)/tb_telemetry
TELEMETRY_HARNESS := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                     dv/model/brn_model_scrub.cpp dv/model/brn_model_tlm.cpp

# The activity measurement samples gate enables and memory selects by their public names.
test-top-telemetry_TOP     = brn_top
test-top-telemetry_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-telemetry_SOURCES = dv/top/tb_telemetry.cpp $(TELEMETRY_HARNESS)
test-top-telemetry_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

$(eval $(call top_binary,tb_telemetry,public,$(TELEMETRY_HARNESS),names))

$(TELEMETRY_DIR)/test_model_tlm: dv/model/test_model_tlm.cpp $(TELEMETRY_HARNESS) $(wildcard dv/common/*.h dv/model/*.h)
	@mkdir -p $(dir $@)
	g++ -std=gnu++20 -O2 -Wall -Wextra -Idv/common -Idv/model dv/model/test_model_tlm.cpp $(TELEMETRY_HARNESS) -lz -o $@

.PHONY: build-test-top-telemetry test-top-telemetry measure-activity-raw

build-test-top-telemetry: $(TELEMETRY_BINARY) $(TELEMETRY_DIR)/test_model_tlm

# The self-test of the raw-event and upload models runs first and leads the log.
test-top-telemetry: build-test-top-telemetry
	@mkdir -p $(TOP_BUILD)/log
	@$(TELEMETRY_DIR)/test_model_tlm > $(TOP_BUILD)/log/model_tlm.log 2>&1; echo $$? > $(TOP_BUILD)/log/model_tlm.rc
	$(call top_run,tb_telemetry,$(TELEMETRY_CASES),test-top-telemetry,,$(TOP_BUILD)/log/model_tlm)

# Outside make test: activity at 1,000 events/s with raw events and housekeeping on.
# Sampling every gate and select through public access makes the run long.
measure-activity-raw: TEST_TIMEOUT = 3600
measure-activity-raw: build-test-top-telemetry
	$(call top_run,tb_telemetry,measure_activity_raw_1k,measure-activity-raw,+window=$(ACTIVITY_WINDOW) +names=$(TELEMETRY_DIR)/names.txt)

TOP_TESTS += test-top-telemetry
