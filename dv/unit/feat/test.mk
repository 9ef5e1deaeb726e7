# ============================================================================
# test.mk : feature unit testbench
# ============================================================================

FEAT_BUILD     ?= $(or $(BUILD),build)/feat
FEAT_ROOT      := $(or $(RTL_ROOT),rtl)
FEAT_TB        := dv/unit/feat
FEAT_SEED      ?= 1
FEAT_BIN       := $(FEAT_BUILD)/tb_feat

# The file lists name paths from the repository root; they are moved under RTL_ROOT
FEAT_RTL       := $(patsubst rtl/%,$(FEAT_ROOT)/%,$(filter %.v,$(shell sed 's@//.*@@' \
                    $(FEAT_ROOT)/lib/lib.f $(FEAT_ROOT)/feat/feat.f 2>/dev/null)))
FEAT_CHECKERS  := $(addprefix $(FEAT_ROOT)/checkers/,brn_fifo_checker.sv brn_ecc_ram_checker.sv \
                    brn_lib_bind.sv brn_feat_checker.sv brn_feat_bind.sv)

# Public signal access is for the upset injection cases. -Wno-fatal: lint runs
# separately with -Wall, and style warnings on the checkers must not stop the build.
FEAT_VFLAGS    := --cc --exe --assert --x-assign unique --x-initial unique --quiet \
                  --public-flat-rw -Wno-fatal -CFLAGS "-std=c++17 -I$(abspath dv/common)"
FEAT_RUNFLAGS  := +verilator+rand+reset+2 +verilator+seed+$(FEAT_SEED) +seed=$(FEAT_SEED)

$(FEAT_BIN): $(FEAT_RTL) $(FEAT_CHECKERS) $(FEAT_TB)/tb_feat.cpp dv/common/test_runner.h \
             $(FEAT_TB)/test.mk
	@mkdir -p $(FEAT_BUILD)
	$(or $(VERILATOR),verilator) $(FEAT_VFLAGS) --top-module brn_feat --Mdir $(FEAT_BUILD)/obj \
	  -o $(abspath $@) +incdir+$(FEAT_ROOT)/include $(FEAT_RTL) $(FEAT_CHECKERS) $(FEAT_TB)/tb_feat.cpp
	+$(MAKE) -s --no-print-directory -C $(FEAT_BUILD)/obj -f Vbrn_feat.mk $(UNIT_MODEL_OPT)

.PHONY: test-feat
test-feat: $(FEAT_BIN)
	@status=0; $(FEAT_BIN) $(FEAT_RUNFLAGS) $(TEST_ARGS) > $(FEAT_BUILD)/test.log 2>&1 || status=$$?; \
	echo $$status > $(FEAT_BUILD)/test.rc; cat $(FEAT_BUILD)/test.log; exit $$status

UNIT_TESTS += test-feat
