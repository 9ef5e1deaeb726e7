# ============================================================================
# test.mk : build and run the latch-up supervisor unit tests
# ============================================================================

RTL_ROOT     ?= rtl
SEL_BUILD    := $(or $(BUILD),build)/sel
SEL_TB       := dv/unit/sel
SEL_LISTS    := $(RTL_ROOT)/lib/lib.f $(RTL_ROOT)/sel/sel.f
SEL_RTL       = $(patsubst rtl/%,$(RTL_ROOT)/%,$(shell sed 's@//.*@@' $(SEL_LISTS)))
SEL_CHECKERS := $(addprefix $(RTL_ROOT)/checkers/,brn_sel_checker.sv brn_sel_bind.sv)
SEL_CHECKERS += $(addprefix $(RTL_ROOT)/checkers/,brn_log_drop_checker.sv brn_log_drop_bind.sv)
SEL_CHECKERS += $(addprefix $(RTL_ROOT)/checkers/,brn_cover_sel.sv brn_cover_sel_bind.sv)
SEL_SOURCES  := $(SEL_TB)/tb_sel.cpp $(SEL_TB)/sel_model.h dv/common/test_runner.h dv/common/brn_sense.h
SEL_BIN      := $(SEL_BUILD)/tb_sel
SEL_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+1

# Public signal access is needed to plant upsets in the triplicated copies
$(SEL_BIN): $(SEL_LISTS) $(SEL_RTL) $(SEL_CHECKERS) $(SEL_SOURCES)
	@mkdir -p $(SEL_BUILD)
	$(or $(VERILATOR),verilator) $(VERILATE_BUILD) --cc --exe --quiet --assert --x-assign unique \
	  --x-initial unique --public-flat-rw -CFLAGS -I$(abspath dv/common) \
	  --top-module brn_sel --Mdir $(SEL_BUILD)/obj -o $(abspath $(SEL_BIN)) \
	  +incdir+$(RTL_ROOT)/include $(SEL_RTL) $(SEL_CHECKERS) $(abspath $(SEL_TB)/tb_sel.cpp)
	+$(MAKE) -s --no-print-directory -C $(SEL_BUILD)/obj -f Vbrn_sel.mk $(UNIT_MODEL_OPT)

.PHONY: test-sel sel-railoff
test-sel: $(SEL_BIN)
	@status=0; timeout $(or $(TEST_TIMEOUT),1200) $(SEL_BIN) $(SEL_RUNFLAGS) $(TEST_ARGS) > $(SEL_BUILD)/test.log 2>&1 || status=$$?; \
	cat $(SEL_BUILD)/test.log; exit $$status

# Worst rail-off time over random latch-ups, against the 320-tick requirement
sel-railoff: $(SEL_BIN)
	@status=0; $(SEL_BIN) $(SEL_RUNFLAGS) railoff_measure > $(SEL_BUILD)/railoff.log 2>&1 || status=$$?; \
	cat $(SEL_BUILD)/railoff.log; exit $$status

UNIT_TESTS += test-sel
