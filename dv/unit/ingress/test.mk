# ============================================================================
# test.mk : build and run the ingress unit tests
# ============================================================================

RTL_ROOT         ?= rtl
INGRESS_BUILD    := $(or $(BUILD),build)/ingress
INGRESS_TB       := dv/unit/ingress
INGRESS_LISTS    := $(RTL_ROOT)/lib/lib.f $(RTL_ROOT)/ingress/ingress.f
INGRESS_RTL       = $(patsubst rtl/%,$(RTL_ROOT)/%,$(shell sed 's@//.*@@' $(INGRESS_LISTS)))
INGRESS_CHECKERS := $(addprefix $(RTL_ROOT)/checkers/,brn_fifo_checker.sv brn_ecc_ram_checker.sv \
                    brn_lib_bind.sv brn_ingress_checker.sv brn_ingress_bind.sv)
INGRESS_CHECKERS += $(addprefix $(RTL_ROOT)/checkers/,brn_log_drop_checker.sv brn_log_drop_bind.sv)
INGRESS_SOURCES  := $(INGRESS_TB)/tb_ingress.cpp $(INGRESS_TB)/ingress_model.h dv/common/test_runner.h
INGRESS_BIN      := $(INGRESS_BUILD)/tb_ingress
INGRESS_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+1

# Public signal access is needed for the upset injection cases. Flattening keeps every
# table memory reachable from the root, whatever the instance count.
$(INGRESS_BIN): $(INGRESS_LISTS) $(INGRESS_RTL) $(INGRESS_CHECKERS) $(INGRESS_SOURCES)
	@mkdir -p $(INGRESS_BUILD)
	$(or $(VERILATOR),verilator) $(VERILATE_BUILD) --cc --exe --quiet --assert --x-assign unique \
	  --x-initial unique --public-flat-rw --flatten -CFLAGS -I$(abspath dv/common) \
	  -CFLAGS -I$(abspath $(INGRESS_TB)) --top-module brn_ingress --Mdir $(INGRESS_BUILD)/obj \
	  -o $(abspath $(INGRESS_BIN)) +incdir+$(RTL_ROOT)/include $(INGRESS_RTL) $(INGRESS_CHECKERS) \
	  $(abspath $(INGRESS_TB)/tb_ingress.cpp)
	+$(MAKE) -s --no-print-directory -C $(INGRESS_BUILD)/obj -f Vbrn_ingress.mk $(UNIT_MODEL_OPT)

.PHONY: test-ingress
test-ingress: $(INGRESS_BIN)
	@status=0; timeout $(or $(TEST_TIMEOUT),1200) $(INGRESS_BIN) $(INGRESS_RUNFLAGS) $(TEST_ARGS) > $(INGRESS_BUILD)/test.log 2>&1 || status=$$?; \
	cat $(INGRESS_BUILD)/test.log; exit $$status

UNIT_TESTS += test-ingress
