# ============================================================================
# robust.mk : top-level upset recovery cases
# ============================================================================

# Read before test.mk, so rule lines use only names set here.
ROBUST_CASES   := $(call read_cases,test-top-robust)
ROBUST_DIR     := $(BUILD)/top/tb_robust
ROBUST_BINARY  := $(ROBUST_DIR)/tb_robust
ROBUST_HARNESS := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                  dv/model/brn_model_scrub.cpp

test-top-robust_TOP     = brn_top
test-top-robust_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-robust_SOURCES = dv/top/tb_robust.cpp $(ROBUST_HARNESS)
test-top-robust_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

# Public access is for the upsets.
$(eval $(call top_binary,tb_robust,public,$(ROBUST_HARNESS),names))

.PHONY: build-test-top-robust test-top-robust

build-test-top-robust: $(ROBUST_BINARY)

test-top-robust: build-test-top-robust
	$(call top_run,tb_robust,$(ROBUST_CASES),test-top-robust,+names=$(ROBUST_DIR)/names.txt)

TOP_TESTS += test-top-robust
