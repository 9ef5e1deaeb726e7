# ============================================================================
# rails.mk : top-level cases of the latch-up supervisor
# ============================================================================

# This file is read before test.mk, so names used in rule lines are set here and the
# variables of test.mk appear only in recipes and recursive assignments.
RAILS_CASES   := $(call read_cases,test-top-rails)
RAILS_BINARY  := $(BUILD)/top/tb_rails/tb_rails
RAILS_HARNESS := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                 dv/model/brn_model_scrub.cpp

test-top-rails_TOP     = brn_top
test-top-rails_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-rails_SOURCES = dv/top/tb_rails.cpp $(TOP_HARNESS)
test-top-rails_FLAGS   = $(TOP_CFLAGS)

$(eval $(call top_binary,tb_rails,plain,$(RAILS_HARNESS)))

.PHONY: build-test-top-rails test-top-rails

build-test-top-rails: $(RAILS_BINARY)

test-top-rails: build-test-top-rails
	$(call top_run,tb_rails,$(RAILS_CASES),test-top-rails,)

TOP_TESTS += test-top-rails
