# ============================================================================
# test.mk : build and run the coincidence unit tests
# ============================================================================

COINC_BUILD    ?= $(or $(BUILD),build)/coinc
COINC_ROOT     := $(or $(RTL_ROOT),rtl)
COINC_TB       := dv/unit/coinc
COINC_SEED     ?= 1

# The .f files name paths from the repository root; they are moved under RTL_ROOT
COINC_RTL      := $(patsubst rtl/%,$(COINC_ROOT)/%,$(filter %.v,$(shell sed 's@//.*@@' $(COINC_ROOT)/lib/lib.f $(COINC_ROOT)/coinc/coinc.f 2>/dev/null)))
COINC_CHECKERS := $(COINC_ROOT)/checkers/brn_coinc_checker.sv $(COINC_ROOT)/checkers/brn_coinc_bind.sv
COINC_CHECKERS += $(COINC_ROOT)/checkers/brn_log_drop_checker.sv $(COINC_ROOT)/checkers/brn_log_drop_bind.sv
COINC_SOURCES  := $(COINC_TB)/tb_coinc.cpp
COINC_HEADERS  := $(COINC_TB)/coinc_bench.h $(COINC_TB)/coinc_model.h dv/common/test_runner.h
COINC_BIN      := $(COINC_BUILD)/tb_coinc

# Public signal access is for the upset injection cases
COINC_VFLAGS   := --cc --exe --assert --x-assign unique --x-initial unique --quiet \
                  --public-flat-rw -Wno-fatal \
                  -CFLAGS "-std=c++17 -I$(abspath dv/common) -I$(abspath $(COINC_TB))"
COINC_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(COINC_SEED)

$(COINC_BIN): $(COINC_RTL) $(COINC_CHECKERS) $(COINC_SOURCES) $(COINC_HEADERS) $(COINC_TB)/test.mk
	@mkdir -p $(COINC_BUILD)
	$(or $(VERILATOR),verilator) $(COINC_VFLAGS) --top-module brn_coinc --Mdir $(COINC_BUILD)/obj -o $(abspath $@) \
	  +incdir+$(COINC_ROOT)/include $(COINC_RTL) $(COINC_CHECKERS) $(COINC_SOURCES)
	+$(MAKE) -s --no-print-directory -C $(COINC_BUILD)/obj -f Vbrn_coinc.mk $(UNIT_MODEL_OPT)

.PHONY: test-coinc
test-coinc: $(COINC_BIN)
	@status=0; $(COINC_BIN) $(COINC_RUNFLAGS) $(TEST_ARGS) > $(COINC_BUILD)/test.log 2>&1 || status=$$?; \
	echo $$status > $(COINC_BUILD)/test.rc; cat $(COINC_BUILD)/test.log; exit $$status

UNIT_TESTS += test-coinc
