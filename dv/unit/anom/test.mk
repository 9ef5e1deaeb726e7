# ============================================================================
# test.mk : anomaly unit testbench and ONNX scores
# ============================================================================

ANOM_BUILD     ?= $(or $(BUILD),build)/anom
ANOM_ROOT      := $(or $(RTL_ROOT),rtl)
ANOM_TB        := dv/unit/anom
ANOM_SEED      ?= 1
ANOM_BIN       := $(ANOM_BUILD)/tb_anom
ANOM_CASES     := $(ANOM_BUILD)/onnx_cases.txt
ANOM_PYTHON    := $(or $(PYTHON),python3)
ANOM_PY_READY  := $(if $(VENV),$(VENV)/.installed)

# The file lists name paths from the repository root; they are moved under RTL_ROOT
ANOM_RTL       := $(patsubst rtl/%,$(ANOM_ROOT)/%,$(filter %.v,$(shell sed 's@//.*@@' \
                    $(ANOM_ROOT)/lib/lib.f $(ANOM_ROOT)/anom/anom.f 2>/dev/null)))
ANOM_CHECKERS  := $(addprefix $(ANOM_ROOT)/checkers/,brn_fifo_checker.sv brn_ecc_ram_checker.sv \
                    brn_lib_bind.sv brn_netmem_bind.sv)
ANOM_CHECKERS  += $(sort $(wildcard $(ANOM_ROOT)/checkers/brn_anom_*.sv))
ANOM_CHECKERS  += $(addprefix $(ANOM_ROOT)/checkers/,brn_cover_anom_unit.sv brn_cover_anom_unit_bind.sv)
ANOM_HEADERS   := $(addprefix $(ANOM_TB)/,anom_model.h anom_names.h) dv/common/test_runner.h

# Public signal access is for the upset and recovery cases. -Wno-fatal: lint runs
# separately with -Wall, and style warnings on the checkers must not stop the build.
ANOM_VFLAGS    := --cc --exe --assert --x-assign unique --x-initial unique --quiet \
                  --public-flat-rw -Wno-fatal \
                  -CFLAGS "-std=c++17 -I$(abspath dv/common) -I$(abspath $(ANOM_TB))"
ANOM_RUNFLAGS  := +verilator+rand+reset+2 +verilator+seed+$(ANOM_SEED) +seed=$(ANOM_SEED)

$(ANOM_BIN): $(ANOM_RTL) $(ANOM_CHECKERS) $(ANOM_TB)/tb_anom.cpp $(ANOM_HEADERS) $(ANOM_TB)/test.mk
	@test -n "$(filter %/brn_anom.v,$(ANOM_RTL))" || { echo "error: no brn_anom in $(ANOM_ROOT)/anom/anom.f"; exit 1; }
	@mkdir -p $(ANOM_BUILD)
	$(or $(VERILATOR),verilator) $(ANOM_VFLAGS) --top-module brn_anom --Mdir $(ANOM_BUILD)/obj \
	  -o $(abspath $@) +incdir+$(ANOM_ROOT)/include $(ANOM_RTL) $(ANOM_CHECKERS) $(ANOM_TB)/tb_anom.cpp
	+$(MAKE) -s --no-print-directory -C $(ANOM_BUILD)/obj -f Vbrn_anom.mk $(UNIT_MODEL_OPT)

# The scores of onnxruntime are written first, and the testbench compares the design with them
$(ANOM_CASES): $(ANOM_TB)/onnx_check.py $(ANOM_TB)/test.mk | $(ANOM_PY_READY)
	@mkdir -p $(ANOM_BUILD)
	$(ANOM_PYTHON) $(ANOM_TB)/onnx_check.py --seed $(ANOM_SEED) --out $@

.PHONY: anom-onnx test-anom
anom-onnx: $(ANOM_CASES)

# The full run writes the scores again, so a failed script leaves no old file behind.
# Cases named in TEST_ARGS run alone, and the scores are written only for the ONNX case.
ANOM_ONNX_RUN := $(if $(TEST_ARGS),$(filter onnx_networks,$(TEST_ARGS)),onnx_networks)

test-anom: $(ANOM_BIN) | $(ANOM_PY_READY)
	@status=0; rm -f $(ANOM_CASES); : > $(ANOM_BUILD)/test.log; \
	$(if $(ANOM_ONNX_RUN),$(ANOM_PYTHON) $(ANOM_TB)/onnx_check.py --seed $(ANOM_SEED) --out $(ANOM_CASES) \
	  >> $(ANOM_BUILD)/test.log 2>&1 || status=1;) \
	$(ANOM_BIN) $(ANOM_RUNFLAGS) +onnx=$(ANOM_CASES) $(TEST_ARGS) >> $(ANOM_BUILD)/test.log 2>&1 || status=1; \
	echo $$status > $(ANOM_BUILD)/test.rc; cat $(ANOM_BUILD)/test.log; exit $$status

UNIT_TESTS += test-anom
