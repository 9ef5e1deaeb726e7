# ============================================================================
# scrub.mk : top-level scrub and memory-error cases, scrub measurements
# ============================================================================

# Read before test.mk, so rule lines use only names set here.
SCRUB_CASES   := $(call read_cases,test-top-scrub)
SCRUB_MEASURE := measure_scrub_pass_200k measure_scrub_pass_400k measure_activity_scrub_1k
SCRUB_DIR     := $(BUILD)/top/tb_scrub
SCRUB_BINARY  := $(SCRUB_DIR)/tb_scrub
SCRUB_HARNESS := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                 dv/model/brn_model_scrub.cpp

# Pass measurements: passes timed, and the pass period that spaces them
SCRUB_PASSES_MEASURED ?= 6
SCRUB_MEASURE_PERIOD  ?= 2

test-top-scrub_TOP     = brn_top
test-top-scrub_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-scrub_SOURCES = dv/top/tb_scrub.cpp $(SCRUB_HARNESS)
test-top-scrub_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

# Public access is for the upsets.
$(eval $(call top_binary,tb_scrub,public,$(SCRUB_HARNESS),names))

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
