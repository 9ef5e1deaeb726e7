# ============================================================================
# test.mk : build and run the scrub unit tests
# ============================================================================

RTL_ROOT       ?= rtl
SCRUB_BUILD    := $(or $(BUILD),build)/scrub
SCRUB_TB       := dv/unit/scrub
SCRUB_LISTS    := $(RTL_ROOT)/scrub/scrub.f
SCRUB_LIB      := $(RTL_ROOT)/lib/brn_tmr_reg.v
SCRUB_RTL       = $(patsubst rtl/%,$(RTL_ROOT)/%,$(shell sed 's@//.*@@' $(SCRUB_LISTS)))
SCRUB_CHECKER  := $(RTL_ROOT)/checkers/brn_scrub_checker.sv
SCRUB_INCLUDES := $(RTL_ROOT)/include/brn_defs.vh
SCRUB_SOURCES  := $(SCRUB_TB)/tb_scrub.cpp dv/common/test_runner.h
SCRUB_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+1

# The second build enables six clients and leaves the client bounds out of the
# checker, so that a client can stall a pass past 50 ms.
SCRUB_STALL_EN := 11'h6A5

# $(call scrub_build,BINARY,BIND,OPTIONS)
define scrub_build
	@mkdir -p $(SCRUB_BUILD)/$(notdir $(1))_obj
	$(or $(VERILATOR),verilator) $(VERILATE_BUILD) --cc --exe --quiet --assert --x-assign unique \
	  --x-initial unique --public-flat-rw -CFLAGS -I$(abspath dv/common) $(3) \
	  --top-module brn_scrub --Mdir $(SCRUB_BUILD)/$(notdir $(1))_obj -o $(abspath $(1)) \
	  +incdir+$(RTL_ROOT)/include $(SCRUB_LIB) $(SCRUB_RTL) $(SCRUB_CHECKER) $(2) $(abspath $(SCRUB_TB)/tb_scrub.cpp)
	+$(MAKE) -s --no-print-directory -C $(SCRUB_BUILD)/$(notdir $(1))_obj -f Vbrn_scrub.mk $(UNIT_MODEL_OPT)
endef

$(SCRUB_BUILD)/tb_scrub: $(SCRUB_LISTS) $(SCRUB_LIB) $(SCRUB_RTL) $(SCRUB_CHECKER) $(SCRUB_INCLUDES) $(SCRUB_SOURCES) \
                         $(RTL_ROOT)/checkers/brn_scrub_bind.sv
	$(call scrub_build,$@,$(RTL_ROOT)/checkers/brn_scrub_bind.sv,)

$(SCRUB_BUILD)/tb_scrub_stall: $(SCRUB_LISTS) $(SCRUB_LIB) $(SCRUB_RTL) $(SCRUB_CHECKER) $(SCRUB_INCLUDES) $(SCRUB_SOURCES) \
                               $(SCRUB_TB)/tb_scrub_stall_bind.sv
	$(call scrub_build,$@,$(SCRUB_TB)/tb_scrub_stall_bind.sv,-GCLIENT_EN="$(SCRUB_STALL_EN)" \
	  -CFLAGS -DTB_CLIENT_EN=0x6A5 -CFLAGS -DTB_STALL)

SCRUB_BINS := $(SCRUB_BUILD)/tb_scrub $(SCRUB_BUILD)/tb_scrub_stall

# Cases named in TEST_ARGS run alone, in each build whose case list holds them
.PHONY: test-scrub
test-scrub: $(SCRUB_BINS)
	@status=0; rm -f $(addsuffix .log,$(SCRUB_BINS)); \
	for bin in $(SCRUB_BINS); do \
	  args=; \
	  if [ -n "$(TEST_ARGS)" ]; then \
	    list=" $$($$bin --list | tr '\n' ' ') "; \
	    for name in $(TEST_ARGS); do case "$$list" in *" $$name "*) args="$$args $$name";; esac; done; \
	    [ -n "$$args" ] || continue; \
	  fi; \
	  echo "== $$(basename $$bin)"; \
	  timeout $(or $(TEST_TIMEOUT),1200) $$bin $(SCRUB_RUNFLAGS) $$args > $$bin.log 2>&1 || status=$$?; \
	  cat $$bin.log; \
	done; \
	for name in $(TEST_ARGS); do \
	  grep -qs "^RUN  $$name " $(addsuffix .log,$(SCRUB_BINS)) || { echo "FAIL $$name: no such test"; status=1; }; \
	done; exit $$status

UNIT_TESTS += test-scrub
