# ============================================================================
# recovery.mk : top-level control-state recovery cases
# ============================================================================

# Read before test.mk, so rule lines use only names set here.
RECOVERY_CASES   := $(call read_cases,test-top-recovery)
RECOVERY_DIR     := $(BUILD)/top/tb_recovery
RECOVERY_BINARY  := $(RECOVERY_DIR)/tb_recovery
RECOVERY_HARNESS := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                    dv/model/brn_model_scrub.cpp

test-top-recovery_TOP     = brn_top
test-top-recovery_LISTS   = $(TOP_LIST) $(CHECKER_LIST)
test-top-recovery_SOURCES = dv/top/tb_recovery.cpp $(RECOVERY_HARNESS)
test-top-recovery_FLAGS   = $(TOP_CFLAGS) $(TOP_PUBLIC)

# Public access is for the upsets.
$(eval $(call top_binary,tb_recovery,public,$(RECOVERY_HARNESS),names))

.PHONY: build-test-top-recovery test-top-recovery

build-test-top-recovery: $(RECOVERY_BINARY)

test-top-recovery: build-test-top-recovery
	$(call top_run,tb_recovery,$(RECOVERY_CASES),test-top-recovery,+names=$(RECOVERY_DIR)/names.txt)

TOP_TESTS += test-top-recovery
