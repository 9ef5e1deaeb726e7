# ============================================================================
# test.mk : classifier unit testbench and ONNX cross-check
# ============================================================================

BNN_BUILD     ?= $(or $(BUILD),build)/bnn
BNN_ROOT      := $(or $(RTL_ROOT),rtl)
BNN_TB        := dv/unit/bnn
BNN_SEED      ?= 1
BNN_BIN       := $(BNN_BUILD)/tb_bnn
BNN_MEM_BIN   := $(BNN_BUILD)/tb_bnn_netmem
BNN_CASES     := $(BNN_BUILD)/onnx_cases.txt
BNN_PYTHON    := $(or $(PYTHON),python3)
BNN_PY_READY  := $(if $(VENV),$(VENV)/.installed)

# The file lists name paths from the repository root; they are moved under RTL_ROOT
BNN_RTL       := $(patsubst rtl/%,$(BNN_ROOT)/%,$(filter %.v,$(shell sed 's@//.*@@' \
                   $(BNN_ROOT)/lib/lib.f $(BNN_ROOT)/bnn/bnn.f 2>/dev/null)))
BNN_CHECKERS  := $(addprefix $(BNN_ROOT)/checkers/,brn_fifo_checker.sv brn_ecc_ram_checker.sv \
                   brn_lib_bind.sv brn_bnn_checker.sv brn_bnn_bind.sv brn_netmem_bind.sv)
BNN_MEM_CHECKERS := $(addprefix $(BNN_ROOT)/checkers/,brn_ecc_ram_checker.sv brn_netmem_bind.sv)
BNN_CHECKERS  += $(addprefix $(BNN_ROOT)/checkers/,brn_log_drop_checker.sv brn_log_drop_bind.sv)
BNN_CHECKERS  += $(addprefix $(BNN_ROOT)/checkers/,brn_bnn_conservation_checker.sv \
                   brn_bnn_conservation_bind.sv)
BNN_CHECKERS  += $(addprefix $(BNN_ROOT)/checkers/,brn_cover_bnn.sv brn_cover_bnn_bind.sv)
BNN_HEADERS   := $(BNN_TB)/bnn_model.h dv/common/test_runner.h

# Public signal access is for the upset injection cases. -Wno-fatal: lint runs
# separately with -Wall, and style warnings on the checkers must not stop the build.
BNN_VFLAGS    := --cc --exe --assert --x-assign unique --x-initial unique --quiet \
                 --public-flat-rw -Wno-fatal \
                 -CFLAGS "-std=c++17 -I$(abspath dv/common) -I$(abspath $(BNN_TB))"
BNN_RUNFLAGS  := +verilator+rand+reset+2 +verilator+seed+$(BNN_SEED) +seed=$(BNN_SEED)

$(BNN_BIN): $(BNN_RTL) $(BNN_CHECKERS) $(BNN_TB)/tb_bnn.cpp $(BNN_HEADERS) $(BNN_TB)/test.mk
	@mkdir -p $(BNN_BUILD)
	$(or $(VERILATOR),verilator) $(BNN_VFLAGS) --top-module brn_bnn --Mdir $(BNN_BUILD)/obj \
	  -o $(abspath $@) +incdir+$(BNN_ROOT)/include $(BNN_RTL) $(BNN_CHECKERS) $(BNN_TB)/tb_bnn.cpp
	+$(MAKE) -s --no-print-directory -C $(BNN_BUILD)/obj -f Vbrn_bnn.mk $(UNIT_MODEL_OPT)

# The network memory alone, for its scrub port, which the unit ties off
$(BNN_MEM_BIN): $(BNN_RTL) $(BNN_MEM_CHECKERS) $(BNN_TB)/tb_bnn_netmem.cpp dv/common/test_runner.h $(BNN_TB)/test.mk
	@mkdir -p $(BNN_BUILD)
	$(or $(VERILATOR),verilator) $(BNN_VFLAGS) --top-module brn_row_mem --Mdir $(BNN_BUILD)/obj_netmem \
	  -o $(abspath $@) +incdir+$(BNN_ROOT)/include $(BNN_RTL) $(BNN_MEM_CHECKERS) $(BNN_TB)/tb_bnn_netmem.cpp
	+$(MAKE) -s --no-print-directory -C $(BNN_BUILD)/obj_netmem -f Vbrn_row_mem.mk $(UNIT_MODEL_OPT)

# The random-network case writes the networks, vectors and RTL results for the ONNX check
$(BNN_CASES): $(BNN_BIN)
	$(BNN_BIN) $(BNN_RUNFLAGS) +dump=$@ random_networks > $(BNN_BUILD)/dump.log 2>&1 || \
	  { cat $(BNN_BUILD)/dump.log; exit 1; }

.PHONY: bnn-onnx test-bnn
bnn-onnx: $(BNN_CASES) | $(BNN_PY_READY)
	@status=0; $(BNN_PYTHON) $(BNN_TB)/onnx_check.py $(BNN_CASES) > $(BNN_BUILD)/onnx.log 2>&1 || \
	  status=$$?; cat $(BNN_BUILD)/onnx.log; exit $$status

# Cases named in TEST_ARGS run alone, each in the binary that holds it, and only
# those binaries are built. The ONNX check runs when the random-network case does.
BNN_MEM_CASES := $(shell sed -n 's/^TEST_CASE(\([a-z0-9_]*\)).*/\1/p' $(BNN_TB)/tb_bnn_netmem.cpp)
BNN_MAIN_ARGS := $(filter-out $(BNN_MEM_CASES),$(TEST_ARGS))
BNN_MEM_ARGS  := $(filter $(BNN_MEM_CASES),$(TEST_ARGS))
BNN_RUN_MAIN  := $(if $(TEST_ARGS),$(BNN_MAIN_ARGS),all)
BNN_RUN_MEM   := $(if $(TEST_ARGS),$(BNN_MEM_ARGS),all)
BNN_RUN_ONNX  := $(if $(TEST_ARGS),$(filter random_networks,$(TEST_ARGS)),all)

# The full run rewrites the dump, so the ONNX check sees this run's results
test-bnn: $(if $(BNN_RUN_MAIN),$(BNN_BIN)) $(if $(BNN_RUN_MEM),$(BNN_MEM_BIN)) | $(BNN_PY_READY)
	@status=0; : > $(BNN_BUILD)/test.log; \
	$(if $(BNN_RUN_MAIN),$(BNN_BIN) $(BNN_RUNFLAGS) +dump=$(BNN_CASES) $(BNN_MAIN_ARGS) \
	  >> $(BNN_BUILD)/test.log 2>&1 || status=$$?;) \
	$(if $(BNN_RUN_MEM),$(BNN_MEM_BIN) $(BNN_RUNFLAGS) $(BNN_MEM_ARGS) >> $(BNN_BUILD)/test.log 2>&1 || status=1;) \
	$(if $(BNN_RUN_ONNX),$(BNN_PYTHON) $(BNN_TB)/onnx_check.py $(BNN_CASES) > $(BNN_BUILD)/onnx.log 2>&1 || status=1; \
	  cat $(BNN_BUILD)/onnx.log >> $(BNN_BUILD)/test.log;) \
	echo $$status > $(BNN_BUILD)/test.rc; cat $(BNN_BUILD)/test.log; exit $$status

UNIT_TESTS += test-bnn
