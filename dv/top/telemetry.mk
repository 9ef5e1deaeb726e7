# ============================================================================
# telemetry.mk : top-level cases of raw-event and housekeeping packets
# ============================================================================

# This file is read before test.mk, so names used in rule lines are set here and the
# variables of test.mk appear only in recipes and recursive assignments.
TELEMETRY_CASES   := raw_selection_200k raw_every_event_1k packets_under_backpressure housekeeping_contents \
                     reset_mid_histogram_packet reset_mid_raw_packet reset_mid_housekeeping_packet \
                     reset_mid_log_packet log_drops_one_tick log_entry_first_tick
TELEMETRY_DIR     := $(BUILD)/top/tb_telemetry
TELEMETRY_BINARY  := $(TELEMETRY_DIR)/tb_telemetry
TELEMETRY_HARNESS := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                     dv/model/brn_model_scrub.cpp dv/model/brn_model_tlm.cpp
TELEMETRY_DEPENDS := dv/top/tb_telemetry.cpp $(TELEMETRY_HARNESS) dv/top/telemetry.mk \
                     $(wildcard dv/common/*.h dv/model/*.h dv/top/*.h) \
                     $(wildcard $(RTL_ROOT)/*/*.v $(RTL_ROOT)/*/*.sv $(RTL_ROOT)/include/*.vh $(RTL_ROOT)/*.f $(RTL_ROOT)/*/*.f)

# The activity measurement samples gate enables and memory selects by their public names.
test-top-telemetry_TOP     = brn_top
test-top-telemetry_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-telemetry_SOURCES = dv/top/tb_telemetry.cpp $(TELEMETRY_HARNESS)
test-top-telemetry_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

$(TELEMETRY_BINARY): $(TELEMETRY_DEPENDS)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(TOP_CFLAGS) $(TOP_PUBLIC) $(or $(VERILATE_BUILD),--build -j 3) \
	  --top-module brn_top --Mdir $(dir $@) -o tb_telemetry \
	  +incdir+$(RTL_ROOT)/include -f $(TOP_LIST) -f $(CHECKER_LIST) \
	  $(abspath dv/top/tb_telemetry.cpp $(TELEMETRY_HARNESS))
	@grep -oh 'brn_top__DOT__[A-Za-z0-9_]*' $(dir $@)Vbrn_top*.h | sort -u | \
	  sed -e 's/__DOT__/./g' -e 's/__BRA__/[/g' -e 's/__KET__/]/g' > $(dir $@)names.txt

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
