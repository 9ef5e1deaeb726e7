# ============================================================================
# test.mk : build and run the configuration engine testbench
# ============================================================================

BUILD        ?= build
RTL_ROOT     ?= rtl
VERILATOR    ?= verilator
TEST_TIMEOUT ?= 1200

CFG_BUILD    := $(BUILD)/cfg
CFG_TB       := dv/unit/cfg
CFG_LISTS    := $(RTL_ROOT)/lib/lib.f $(RTL_ROOT)/cfg/cfg.f
CFG_CHECKERS := $(RTL_ROOT)/checkers/brn_fifo_checker.sv $(RTL_ROOT)/checkers/brn_ecc_ram_checker.sv \
                $(RTL_ROOT)/checkers/brn_lib_bind.sv $(RTL_ROOT)/checkers/brn_cfg_checker.sv \
                $(RTL_ROOT)/checkers/brn_cfg_bind.sv
CFG_CHECKERS += $(addprefix $(RTL_ROOT)/checkers/,brn_cover_cfg.sv brn_cover_cfg_bind.sv)

# Public access is needed to plant illegal states.
CFG_VFLAGS   := --cc --exe --assert --x-assign unique --x-initial unique \
                --public-flat-rw --top-module brn_cfg --Mdir $(CFG_BUILD)/obj -o tb_cfg \
                -CFLAGS "-std=c++17 -I$(abspath dv/common)" -LDFLAGS -lz
CFG_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+1

.PHONY: build-test-cfg test-cfg
build-test-cfg:
	@mkdir -p $(CFG_BUILD)
	$(VERILATOR) $(CFG_VFLAGS) +incdir+$(RTL_ROOT)/include $(addprefix -f ,$(CFG_LISTS)) \
	  $(CFG_CHECKERS) $(abspath $(CFG_TB)/tb_cfg.cpp) $(abspath $(CFG_TB)/tb_upload.cpp) \
	  $(abspath $(CFG_TB)/tb_cfg_reset.cpp) \
	  $(abspath dv/common/brn_image.cpp)
	+$(MAKE) -s --no-print-directory -C $(CFG_BUILD)/obj -f Vbrn_cfg.mk $(UNIT_MODEL_OPT)

# The cases run as separate processes, CFG_JOBS at a time, each under the time limit,
# because their sum at the slow SPI settings comes close to it. A case keeps its seed,
# which the runner derives from the base seed and the case name. Cases named in
# TEST_ARGS run alone.
CFG_JOBS ?= 4

test-cfg: build-test-cfg
	@mkdir -p $(BUILD)/test $(CFG_BUILD)/log
	@status=0; \
	cases=$(if $(TEST_ARGS),"$(TEST_ARGS)",$$($(CFG_BUILD)/obj/tb_cfg --list)) || { echo "FAIL test-cfg: no case list"; exit 1; }; \
	printf '%s\n' $$cases | xargs -P $(CFG_JOBS) -I{} sh -c \
	  'timeout $(TEST_TIMEOUT) $(CFG_BUILD)/obj/tb_cfg $(CFG_RUNFLAGS) {} > $(CFG_BUILD)/log/{}.log 2>&1; \
	   echo $$? > $(CFG_BUILD)/log/{}.rc'; \
	: > $(CFG_BUILD)/test.log; \
	for name in $$cases; do \
	  cat $(CFG_BUILD)/log/$$name.log >> $(CFG_BUILD)/test.log; \
	  grep -q "^PASS $$name$$\|^FAIL $$name:" $(CFG_BUILD)/log/$$name.log || \
	    echo "FAIL $$name: exit $$(cat $(CFG_BUILD)/log/$$name.rc) without a result" >> $(CFG_BUILD)/test.log; \
	  [ "$$(cat $(CFG_BUILD)/log/$$name.rc)" = 0 ] || status=1; \
	done; \
	cp $(CFG_BUILD)/test.log $(BUILD)/test/test-cfg.log; \
	echo $$status > $(BUILD)/test/test-cfg.rc; \
	cat $(CFG_BUILD)/test.log; \
	exit $$status

UNIT_TESTS += test-cfg

# ---- Flash model rules --------------------------------------------------------

CXX          ?= g++

.PHONY: test-flash
test-flash:
	@mkdir -p $(CFG_BUILD) $(BUILD)/test
	$(CXX) -O2 -std=c++17 -Idv/common -o $(CFG_BUILD)/tb_flash $(CFG_TB)/tb_flash.cpp
	@status=0; \
	timeout $(TEST_TIMEOUT) $(CFG_BUILD)/tb_flash > $(CFG_BUILD)/flash.log 2>&1 || status=$$?; \
	cp $(CFG_BUILD)/flash.log $(BUILD)/test/test-flash.log; \
	echo $$status > $(BUILD)/test/test-flash.rc; \
	cat $(CFG_BUILD)/flash.log; \
	exit $$status

UNIT_TESTS += test-flash
