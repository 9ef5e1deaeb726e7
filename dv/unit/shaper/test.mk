# ============================================================================
# test.mk : build and run the shaper unit tests
# ============================================================================

RTL_ROOT        ?= rtl
SHAPER_BUILD    := $(or $(BUILD),build)/shaper
SHAPER_TB       := dv/unit/shaper
SHAPER_LISTS    := $(RTL_ROOT)/lib/lib.f $(RTL_ROOT)/shaper/shaper.f
SHAPER_RTL       = $(patsubst rtl/%,$(RTL_ROOT)/%,$(shell sed 's@//.*@@' $(SHAPER_LISTS)))
SHAPER_CHECKERS := $(addprefix $(RTL_ROOT)/checkers/,brn_fifo_checker.sv brn_ecc_ram_checker.sv \
                   brn_lib_bind.sv brn_shaper_checker.sv brn_shaper_bind.sv)
SHAPER_CHECKERS += $(addprefix $(RTL_ROOT)/checkers/,brn_log_drop_checker.sv brn_log_drop_bind.sv)
SHAPER_SOURCES  := $(SHAPER_TB)/tb_shaper.cpp $(SHAPER_TB)/shaper_bench.h $(SHAPER_TB)/shaper_model.h \
                   dv/common/test_runner.h
SHAPER_BIN      := $(SHAPER_BUILD)/tb_shaper
SHAPER_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+1

# Public signal access is needed for the upset injection cases, and the hierarchy is
# flattened so that internal signals have the same names in both simulators
$(SHAPER_BIN): $(SHAPER_LISTS) $(SHAPER_RTL) $(SHAPER_CHECKERS) $(SHAPER_SOURCES)
	@mkdir -p $(SHAPER_BUILD)
	$(or $(VERILATOR),verilator) $(VERILATE_BUILD) --cc --exe --quiet --assert --x-assign unique \
	  --x-initial unique --public-flat-rw --flatten -CFLAGS -I$(abspath dv/common) \
	  -CFLAGS -I$(abspath $(SHAPER_TB)) --top-module brn_shaper --Mdir $(SHAPER_BUILD)/obj \
	  -o $(abspath $(SHAPER_BIN)) +incdir+$(RTL_ROOT)/include $(SHAPER_RTL) $(SHAPER_CHECKERS) \
	  $(abspath $(SHAPER_TB)/tb_shaper.cpp)
	+$(MAKE) -s --no-print-directory -C $(SHAPER_BUILD)/obj -f Vbrn_shaper.mk $(UNIT_MODEL_OPT)

.PHONY: test-shaper shaper-accuracy
test-shaper: $(SHAPER_BIN)
	@status=0; timeout $(or $(TEST_TIMEOUT),1200) $(SHAPER_BIN) $(SHAPER_RUNFLAGS) $(TEST_ARGS) > $(SHAPER_BUILD)/test.log 2>&1 || status=$$?; \
	cat $(SHAPER_BUILD)/test.log; exit $$status

shaper-accuracy: $(SHAPER_BIN)
	@status=0; timeout $(or $(TEST_TIMEOUT),1200) $(SHAPER_BIN) $(SHAPER_RUNFLAGS) accuracy_all_settings > $(SHAPER_BUILD)/accuracy.log 2>&1 \
	  || status=$$?; grep -E '^(shaper accuracy|PASS|FAIL|  )' $(SHAPER_BUILD)/accuracy.log; exit $$status

UNIT_TESTS += test-shaper
