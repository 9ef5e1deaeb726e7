# ============================================================================
# test.mk : build and run the histogram unit tests
# ============================================================================

RTL_ROOT     ?= rtl
HIST_BUILD    := $(or $(BUILD),build)/hist
HIST_TB       := dv/unit/hist
HIST_LISTS    := $(RTL_ROOT)/lib/lib.f $(RTL_ROOT)/hist/hist.f
HIST_RTL       = $(patsubst rtl/%,$(RTL_ROOT)/%,$(shell sed 's@//.*@@' $(HIST_LISTS)))
HIST_CHECKERS := $(addprefix $(RTL_ROOT)/checkers/,brn_fifo_checker.sv brn_ecc_ram_checker.sv \
                brn_lib_bind.sv brn_hist_checker.sv brn_hist_bind.sv)
HIST_CHECKERS += $(addprefix $(RTL_ROOT)/checkers/,brn_log_drop_checker.sv brn_log_drop_bind.sv)
HIST_CHECKERS += $(addprefix $(RTL_ROOT)/checkers/,brn_hist_conservation_checker.sv brn_hist_conservation_bind.sv)
HIST_SOURCES  := $(HIST_TB)/tb_hist.cpp dv/common/test_runner.h
HIST_BIN      := $(HIST_BUILD)/tb_hist
HIST_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+1

# Public signal access is needed to plant memory upsets and an illegal state
$(HIST_BIN): $(HIST_LISTS) $(HIST_RTL) $(HIST_CHECKERS) $(HIST_SOURCES)
	@mkdir -p $(HIST_BUILD)
	$(or $(VERILATOR),verilator) $(VERILATE_BUILD) --cc --exe --quiet --assert --x-assign unique \
	  --x-initial unique --public-flat-rw -CFLAGS -I$(abspath dv/common) \
	  --top-module brn_hist --Mdir $(HIST_BUILD)/obj -o $(abspath $(HIST_BIN)) \
	  +incdir+$(RTL_ROOT)/include $(HIST_RTL) $(HIST_CHECKERS) $(abspath $(HIST_TB)/tb_hist.cpp)
	+$(MAKE) -s --no-print-directory -C $(HIST_BUILD)/obj -f Vbrn_hist.mk $(UNIT_MODEL_OPT)

.PHONY: test-hist
test-hist: $(HIST_BIN)
	@status=0; timeout $(or $(TEST_TIMEOUT),1200) $(HIST_BIN) $(HIST_RUNFLAGS) $(TEST_ARGS) > $(HIST_BUILD)/test.log 2>&1 || status=$$?; \
	cat $(HIST_BUILD)/test.log; exit $$status

UNIT_TESTS += test-hist
