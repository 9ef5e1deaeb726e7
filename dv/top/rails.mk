# ============================================================================
# rails.mk : top-level cases of the latch-up supervisor
# ============================================================================

# This file is read before test.mk, so names used in rule lines are set here and the
# variables of test.mk appear only in recipes and recursive assignments.
RAILS_CASES   := $(call read_cases,test-top-rails)
RAILS_BINARY  := $(BUILD)/top/tb_rails/tb_rails
RAILS_HARNESS := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                 dv/model/brn_model_scrub.cpp
RAILS_DEPENDS := dv/top/tb_rails.cpp $(RAILS_HARNESS) dv/top/rails.mk \
                 $(wildcard dv/common/*.h dv/model/*.h dv/top/*.h) \
                 $(wildcard $(RTL_ROOT)/*/*.v $(RTL_ROOT)/*/*.sv $(RTL_ROOT)/include/*.vh $(RTL_ROOT)/*.f $(RTL_ROOT)/*/*.f)

test-top-rails_TOP     = brn_top
test-top-rails_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-rails_SOURCES = dv/top/tb_rails.cpp $(TOP_HARNESS)
test-top-rails_FLAGS   = $(TOP_CFLAGS)

# Built through $(VERILATOR), so the simulator runs of tools.mk take this target too.
$(RAILS_BINARY): $(RAILS_DEPENDS)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(TOP_CFLAGS) $(or $(VERILATE_BUILD),--build -j 0) \
	  --top-module brn_top --Mdir $(dir $@) -o tb_rails \
	  +incdir+$(RTL_ROOT)/include -f $(TOP_LIST) -f $(CHECKER_LIST) \
	  $(abspath dv/top/tb_rails.cpp $(TOP_HARNESS))

.PHONY: build-test-top-rails test-top-rails

build-test-top-rails: $(RAILS_BINARY)

test-top-rails: build-test-top-rails
	$(call top_run,tb_rails,$(RAILS_CASES),test-top-rails,)

TOP_TESTS += test-top-rails
