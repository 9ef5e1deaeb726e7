# ============================================================================
# scrub.mk : top-level scrub and memory-error cases, scrub measurements
# ============================================================================

# Read before test.mk, so rule lines use only names set here.
SCRUB_CASES   := scrub_pass_timing scrub_single_shadow_words scrub_single_in_use_words \
                 scrub_double_shadow_words weight_ue_mid_event table_ue_bank_in_force \
                 ingress_ue_bank_in_force counter_ue_during_readout queue_ue_under_traffic \
                 ue_during_region_reload ue_during_image_swap writeback_meets_config_write \
                 writeback_meets_row_write writeback_meets_functional_write \
                 queue_single_under_traffic reset_mid_pass hist_count_copy_upset shaper_pipeline_upset
SCRUB_MEASURE := measure_scrub_pass_200k measure_scrub_pass_400k measure_activity_scrub_1k
SCRUB_DIR     := $(BUILD)/top/tb_scrub
SCRUB_BINARY  := $(SCRUB_DIR)/tb_scrub
SCRUB_HARNESS := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                 dv/model/brn_model_scrub.cpp
SCRUB_DEPENDS := dv/top/tb_scrub.cpp $(SCRUB_HARNESS) dv/top/scrub.mk \
                 $(wildcard dv/common/*.h dv/model/*.h dv/top/*.h) \
                 $(wildcard $(RTL_ROOT)/*/*.v $(RTL_ROOT)/*/*.sv $(RTL_ROOT)/include/*.vh $(RTL_ROOT)/*.f $(RTL_ROOT)/*/*.f)

# Pass measurements: passes timed, and the pass period that spaces them
SCRUB_PASSES_MEASURED ?= 6
SCRUB_MEASURE_PERIOD  ?= 2

test-top-scrub_TOP     = brn_top
test-top-scrub_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-scrub_SOURCES = dv/top/tb_scrub.cpp $(SCRUB_HARNESS)
test-top-scrub_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

# Built with public access for the upsets; the public names go to names.txt.
$(SCRUB_BINARY): $(SCRUB_DEPENDS)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(TOP_CFLAGS) $(TOP_PUBLIC) $(or $(VERILATE_BUILD),--build -j 3) \
	  --top-module brn_top --Mdir $(dir $@) -o tb_scrub \
	  +incdir+$(RTL_ROOT)/include -f $(TOP_LIST) -f $(CHECKER_LIST) \
	  $(abspath dv/top/tb_scrub.cpp $(SCRUB_HARNESS))
	@grep -oh 'brn_top__DOT__[A-Za-z0-9_]*' $(dir $@)Vbrn_top*.h | sort -u | \
	  sed -e 's/__DOT__/./g' -e 's/__BRA__/[/g' -e 's/__KET__/]/g' > $(dir $@)names.txt

.PHONY: build-test-top-scrub test-top-scrub measure-scrub

build-test-top-scrub: $(SCRUB_BINARY)

test-top-scrub: build-test-top-scrub
	$(call top_run,tb_scrub,$(SCRUB_CASES),test-top-scrub,+names=$(SCRUB_DIR)/names.txt)

# Outside CI: pass time at 200,000 and 400,000 events/s, activity at 1,000 events/s.
# A measurement runs for many passes, so it gets the long time-out of the other measurements.
measure-scrub: TEST_TIMEOUT = 14400
measure-scrub: build-test-top-scrub
	$(call top_run,tb_scrub,$(SCRUB_MEASURE),measure-scrub,+names=$(SCRUB_DIR)/names.txt \
	  +passes=$(SCRUB_PASSES_MEASURED) +scrub_period=$(SCRUB_MEASURE_PERIOD))

TOP_TESTS += test-top-scrub
