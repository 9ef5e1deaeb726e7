# ============================================================================
# test.mk : top-level tests, model self-test and target measurements
# ============================================================================

TOP_BUILD    := $(BUILD)/top
TOP_JOBS     ?= $(shell nproc)
TOP_SEED     ?= 1
TOP_PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) +seed=$(TOP_SEED)

TOP_HARNESS  := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                dv/model/brn_model_scrub.cpp
TOP_HEADERS  := $(wildcard dv/common/*.h dv/model/*.h dv/top/*.h)
TOP_RTL      := $(wildcard $(RTL_ROOT)/*/*.v $(RTL_ROOT)/*/*.sv $(RTL_ROOT)/include/*.vh $(RTL_ROOT)/*.f $(RTL_ROOT)/*/*.f)
TOP_CFLAGS   := -CFLAGS -std=gnu++20 -CFLAGS -I$(abspath dv/top) -O3 -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2"
TOP_PUBLIC   := dv/top/public.vlt --vpi

# Cases of make test; the long measurements have targets of their own.
TOP_CASES    := $(call read_cases,test-top)
TOP_UPSET_CASES := $(call read_cases,test-top-upset)

# Each of the three loss parts needs LOSS_EVENTS coincident events, so 36 periods of
# 10 ms give about 0.36 s of simulated time at about 200,000 coincident events/s.
LOSS_PARTS      := measure_loss_200k_1 measure_loss_200k_2 measure_loss_200k_3
LOSS_PERIODS    ?= 36
LOSS_SPACING    ?= 640000
LOSS_RATE       ?= 210000
LOSS_EVENTS     ?= 67000
LOSS_TOTAL      ?= 200000
SWAP_COUNT      ?= 22
SWAP_SPACING    ?= 448000
STRESS_PERIODS  ?= 12
STRESS_SEEDS    ?= 1 2 3
ACTIVITY_WINDOW ?= 3200000

# Variables read by the simulator flow of every registered test. DEPENDS names
# files that the build needs first.
test-top_TOP           := brn_top
test-top_LISTS         := $(TOP_LIST) $(CHECKER_LIST)
test-top_SOURCES       := dv/top/tb_top.cpp $(TOP_HARNESS)
test-top_FLAGS          = $(TOP_CFLAGS) -CFLAGS -I$(abspath $(SPEC_TABLE_DIR))
test-top_DEPENDS        = $(SPEC_TABLE)
test-top-upset_TOP     := brn_top
test-top-upset_LISTS   := $(TOP_LIST) $(CHECKER_LIST)
test-top-upset_SOURCES := dv/top/tb_upset.cpp $(TOP_HARNESS)
test-top-upset_FLAGS   := $(TOP_CFLAGS) $(TOP_PUBLIC)

# ---- Builds ---------------------------------------------------------------------

# tb_top reads the reset values of the register map from a table written from the
# specification. The linking make takes the include folder from USER_CPPFLAGS.
SPEC_TABLE_DIR := $(TOP_BUILD)/generated
SPEC_TABLE     := $(SPEC_TABLE_DIR)/brn_spec_regs.h
SPEC_SOURCES   := doc/interface.rst $(wildcard doc/spec/*.rst) scripts/gen_reg_table.py scripts/spec_regs.py \
                  scripts/check_spec.py

$(SPEC_TABLE): $(SPEC_SOURCES)
	@mkdir -p $(dir $@)
	python3 scripts/gen_reg_table.py --cxx $@

$(TOP_BUILD)/tb_top/tb_top: $(SPEC_TABLE)
$(TOP_BUILD)/tb_top/tb_top: export USER_CPPFLAGS = -I$(abspath $(SPEC_TABLE_DIR))

# Each testbench links the shared model of the public flags it needs.
$(eval $(call top_binary,tb_top,plain,$(TOP_HARNESS)))
$(eval $(call top_binary,tb_upset,public,$(TOP_HARNESS),names))
$(eval $(call top_binary,tb_measure,public,$(TOP_HARNESS),names))
$(eval $(call top_binary,tb_loss,plain,$(TOP_HARNESS)))

$(TOP_BUILD)/model/test_model: dv/model/test_model.cpp $(TOP_HARNESS) $(TOP_HEADERS)
	@mkdir -p $(TOP_BUILD)/model
	g++ -std=gnu++20 -O2 -Wall -Wextra -Idv/common -Idv/model dv/model/test_model.cpp $(TOP_HARNESS) -lz -o $@

# ---- Runs -----------------------------------------------------------------------

# $(call top_run,BINARY,CASES,TARGET,PLUSARGS,FIRST_LOG) runs each case as its own
# process, TOP_JOBS at once, and gathers the logs in case order into
# $(BUILD)/test/TARGET.log after FIRST_LOG, if given. The testbench starts the processes
# itself: the cases that start from the same boot are forked from one process that
# booted once for them. Its own log, with the processor seconds of each shared boot,
# comes before the case logs.
define top_run
	@mkdir -p $(BUILD)/test $(TOP_BUILD)/log
	@status=0; \
	for name in $(2); do rm -f $(TOP_BUILD)/log/$$name.log $(TOP_BUILD)/log/$$name.rc; done; \
	$(TOP_BUILD)/$(1)/$(1) $(TOP_PLUSARGS) $(4) +jobs=$(TOP_JOBS) +logs=$(TOP_BUILD)/log +timeout=$(TEST_TIMEOUT) \
	  $(2) > $(TOP_BUILD)/log/$(3).runner.log 2>&1 || status=1; \
	: > $(TOP_BUILD)/log/$(3).log; \
	for first in $(5); do \
	  cat $$first.log >> $(TOP_BUILD)/log/$(3).log; \
	  [ "$$(cat $$first.rc)" = 0 ] || status=1; \
	done; \
	cat $(TOP_BUILD)/log/$(3).runner.log >> $(TOP_BUILD)/log/$(3).log; \
	for name in $(2); do \
	  [ ! -f $(TOP_BUILD)/log/$$name.log ] || cat $(TOP_BUILD)/log/$$name.log >> $(TOP_BUILD)/log/$(3).log; \
	  rc=$$(cat $(TOP_BUILD)/log/$$name.rc 2>/dev/null || echo none); \
	  grep -q "^PASS $$name$$\|^FAIL $$name:" $(TOP_BUILD)/log/$$name.log 2>/dev/null || \
	    echo "FAIL $$name: exit $$rc without a result" >> $(TOP_BUILD)/log/$(3).log; \
	  [ "$$rc" = 0 ] || status=1; \
	done; \
	cp $(TOP_BUILD)/log/$(3).log $(BUILD)/test/$(3).log; \
	echo $$status > $(BUILD)/test/$(3).rc; \
	cat $(BUILD)/test/$(3).log; \
	exit $$status
endef

.PHONY: build-test-top build-test-top-upset test-top test-top-upset measure-loss measure-loss-swaps \
        measure-stress measure-activity measure-top

build-test-top: $(TOP_BUILD)/tb_top/tb_top $(TOP_BUILD)/model/test_model
build-test-top-upset: $(TOP_BUILD)/tb_upset/tb_upset

# The model self-test runs first and its results lead the top-level log.
test-top: build-test-top
	@mkdir -p $(TOP_BUILD)/log
	@$(TOP_BUILD)/model/test_model > $(TOP_BUILD)/log/model.log 2>&1; echo $$? > $(TOP_BUILD)/log/model.rc
	$(call top_run,tb_top,$(TOP_CASES),test-top,,$(TOP_BUILD)/log/model)

test-top-upset: build-test-top-upset
	$(call top_run,tb_upset,$(TOP_UPSET_CASES),test-top-upset,+names=$(TOP_BUILD)/tb_upset/names.txt)

# The total line needs every part's figures, so a missing part fails the target.
measure-loss: $(TOP_BUILD)/tb_loss/tb_loss
	$(call top_run,tb_loss,$(LOSS_PARTS),measure-loss,+periods=$(LOSS_PERIODS) +spacing=$(LOSS_SPACING) \
	  +rate=$(LOSS_RATE) +events=$(LOSS_EVENTS))
	@awk -v parts=$(words $(LOSS_PARTS)) -v total=$(LOSS_TOTAL) \
	  '/^TARGET loss_200k part/ { seen++; count = $$12; gsub(/[^0-9]/, "", count); lost += count; events += $$9; ms += $$16 } \
	   /^  dead time:/ { dead_seen++; dead += $$3; model += $$9; ticks += $$(NF - 2) } \
	   / s of processor time$$/ { seconds += $$3 } \
	   END { if (seen != parts || dead_seen != parts || events < total) { \
	           print "FAIL measure-loss: " seen " parts, " dead_seen " dead-time lines, " events " events"; exit 1 } \
	         loss = 100 * lost / events; \
	         printf "TARGET loss_200k: %.4f %% lost of %d coincident events (%d lost), %.1f ms, resolution %.5f %%, limit 0.1 %%\n", \
	                loss, events, lost, ms, 100 / events; \
	         printf "TARGET loss_200k dead time: %d triggers in the packets, model %d\n", dead, model; \
	         printf "  %d ticks simulated in %.1f processor seconds\n", ticks, seconds; \
	         exit !(loss <= 0.1 && dead == model) }' $(BUILD)/test/measure-loss.log | tee -a $(BUILD)/test/measure-loss.log

measure-loss-swaps: $(TOP_BUILD)/tb_loss/tb_loss
	$(call top_run,tb_loss,measure_loss_swaps,measure-loss-swaps,+swaps=$(SWAP_COUNT) +spacing=$(SWAP_SPACING) \
	  +rate=$(LOSS_RATE))

# Each seed of STRESS_SEEDS runs the stress case as a process of its own. The target
# fails unless every seed passes, and the total line adds the figures of all seeds.
measure-stress: $(TOP_BUILD)/tb_measure/tb_measure
	@mkdir -p $(BUILD)/test $(TOP_BUILD)/log
	@[ $(words $(STRESS_SEEDS)) -ge 3 ] || { echo "FAIL measure-stress: $(words $(STRESS_SEEDS)) seeds given, at least 3 needed"; exit 1; }
	@printf '%s\n' $(STRESS_SEEDS) | xargs -P $(TOP_JOBS) -I{} sh -c \
	  'timeout $(TEST_TIMEOUT) $(TOP_BUILD)/tb_measure/tb_measure +verilator+rand+reset+2 +verilator+seed+{} +seed={} \
	     +periods=$(STRESS_PERIODS) +names=$(TOP_BUILD)/tb_measure/names.txt measure_stress_400k \
	     > $(TOP_BUILD)/log/measure_stress_400k_seed{}.log 2>&1; \
	   echo $$? > $(TOP_BUILD)/log/measure_stress_400k_seed{}.rc'
	@status=0; log=$(BUILD)/test/measure-stress.log; : > $$log; \
	for seed in $(STRESS_SEEDS); do \
	  run=$(TOP_BUILD)/log/measure_stress_400k_seed$$seed; \
	  echo "SEED $$seed" >> $$log; \
	  cat $$run.log >> $$log; \
	  rc=$$(cat $$run.rc); \
	  grep -q "^PASS measure_stress_400k$$" $$run.log || { echo "FAIL measure_stress_400k seed $$seed: exit $$rc without a pass" >> $$log; status=1; }; \
	  [ "$$rc" = 0 ] || status=1; \
	done; \
	awk -v seeds=$(words $(STRESS_SEEDS)) \
	  '/^SEED / { seed = $$2 } \
	   /^PASS measure_stress_400k$$/ { passed++ } \
	   / s of processor time$$/ { seconds += $$3 } \
	   /^  [0-9]+ ticks simulated$$/ { ticks += $$1 } \
	   /^TARGET stress_400k:/ { seen++; triggers += $$3; periods += $$6; ms += $$9; conserved += $$19; dead += $$24; model += $$26; \
	                            line = $$0; sub(/^TARGET stress_400k: /, "", line); printf "TARGET stress_400k seed %s: %s\n", seed, line } \
	   END { printf "TARGET stress_400k total: %d of %d seeds passed, %d triggers in %d periods over %.1f ms, " \
	                "conserved in %d periods, dead time %d, model %d\n", passed, seeds, triggers, periods, ms, conserved, dead, model; \
	         printf "  %d ticks simulated in %.1f processor seconds\n", ticks, seconds; \
	         exit !(passed == seeds && seen == seeds && dead == model) }' $$log > $$log.total || status=1; \
	cat $$log.total >> $$log; \
	rm -f $$log.total; \
	echo $$status > $(BUILD)/test/measure-stress.rc; \
	cat $$log; \
	exit $$status

measure-activity: $(TOP_BUILD)/tb_measure/tb_measure
	$(call top_run,tb_measure,measure_activity_1k,measure-activity,+window=$(ACTIVITY_WINDOW) +names=$(TOP_BUILD)/tb_measure/names.txt)

# The long measurements run for up to an hour each in Verilator.
measure-loss measure-loss-swaps measure-stress: TEST_TIMEOUT = 14400

measure-top: measure-loss measure-loss-swaps measure-stress measure-activity

TOP_TESTS += test-top test-top-upset
