# ============================================================================
# test.mk : reference image fixture and the specification check
# ============================================================================

FIXTURE_DIR    := dv/tests/fixtures
FIXTURE_BUILD  := $(BUILD)/fixtures
FIXTURE_BINARY := $(FIXTURE_BUILD)/test_image
FIXTURE_CASES  := $(call read_cases,test-fixtures)

$(FIXTURE_BINARY): dv/tests/test_image.cpp dv/common/brn_image.cpp dv/common/brn_image.h dv/common/test_runner.h
	@mkdir -p $(dir $@)
	g++ -std=gnu++20 -O2 -Wall -Wextra -Idv/common dv/tests/test_image.cpp dv/common/brn_image.cpp -lz -o $@

.PHONY: test-fixtures

# The generator must still write the committed files byte for byte.
test-fixtures: $(FIXTURE_BINARY)
	@status=0; \
	rm -rf $(FIXTURE_BUILD)/generated; \
	if python3 $(FIXTURE_DIR)/gen_image.py --out $(FIXTURE_BUILD)/generated && \
	   cmp $(FIXTURE_BUILD)/generated/reference_image.hex $(FIXTURE_DIR)/reference_image.hex && \
	   cmp $(FIXTURE_BUILD)/generated/reference_fields.txt $(FIXTURE_DIR)/reference_fields.txt; then \
	  echo "PASS fixture_generator"; \
	else \
	  echo "FAIL fixture_generator: the generator no longer writes the committed files"; status=1; \
	fi; \
	timeout $(TEST_TIMEOUT) $(FIXTURE_BINARY) +fixtures=$(FIXTURE_DIR) $(filter-out fixture_generator,$(FIXTURE_CASES)) || status=1; \
	exit $$status

UNIT_TESTS += test-fixtures

# ---- Specification check -------------------------------------------------------

# Ports, register map, field tables and opcodes of the specification against the RTL,
# the register headers and the reference model. Each group prints one result.
.PHONY: check-spec
check-spec:
	python3 scripts/check_spec.py

UNIT_TESTS += check-spec
