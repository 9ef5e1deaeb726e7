# ============================================================================
# test.mk : build and run the telemetry unit tests
# ============================================================================

RTL_ROOT     ?= rtl
TLM_BUILD    := $(or $(BUILD),build)/tlm
TLM_TB       := dv/unit/tlm
TLM_LISTS    := $(RTL_ROOT)/lib/lib.f $(RTL_ROOT)/tlm/tlm.f
TLM_RTL       = $(patsubst rtl/%,$(RTL_ROOT)/%,$(shell sed 's@//.*@@' $(TLM_LISTS)))
TLM_CHECKERS := $(addprefix $(RTL_ROOT)/checkers/,brn_fifo_checker.sv brn_ecc_ram_checker.sv \
                brn_lib_bind.sv brn_tlm_checker.sv brn_tlm_bind.sv)
TLM_CHECKERS += $(addprefix $(RTL_ROOT)/checkers/,brn_cover_tlm.sv brn_cover_tlm_bind.sv)
TLM_SOURCES  := $(TLM_TB)/tb_tlm.cpp dv/common/test_runner.h dv/common/brn_crc.h
TLM_BIN      := $(TLM_BUILD)/tb_tlm
TLM_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+1

# Public signal access is needed to plant an illegal state and read the table memory
$(TLM_BIN): $(TLM_LISTS) $(TLM_RTL) $(TLM_CHECKERS) $(TLM_SOURCES)
	@mkdir -p $(TLM_BUILD)
	$(or $(VERILATOR),verilator) $(VERILATE_BUILD) --cc --exe --quiet --assert --x-assign unique \
	  --x-initial unique --public-flat-rw -CFLAGS -I$(abspath dv/common) -LDFLAGS -lz \
	  --top-module brn_tlm --Mdir $(TLM_BUILD)/obj -o $(abspath $(TLM_BIN)) \
	  +incdir+$(RTL_ROOT)/include $(TLM_RTL) $(TLM_CHECKERS) $(abspath $(TLM_TB)/tb_tlm.cpp)
	+$(MAKE) -s --no-print-directory -C $(TLM_BUILD)/obj -f Vbrn_tlm.mk $(UNIT_MODEL_OPT)

.PHONY: test-tlm
test-tlm: $(TLM_BIN)
	@status=0; timeout $(or $(TEST_TIMEOUT),1200) $(TLM_BIN) $(TLM_RUNFLAGS) $(TEST_ARGS) > $(TLM_BUILD)/test.log 2>&1 || status=$$?; \
	cat $(TLM_BUILD)/test.log; exit $$status

UNIT_TESTS += test-tlm
