# ============================================================================
# Makefile : lint, tests, elaboration and synthesis of Beroun-BNN
# ============================================================================

SHELL         := bash
.SHELLFLAGS   := -euo pipefail -c
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:
MAKEFLAGS     += --no-builtin-rules

# ---- Locations --------------------------------------------------------------

# RTL_ROOT may point to a copy of rtl/ (mutant runs), so every RTL path is built from it.
# Test models are instrumented for coverage unless COVERAGE=0, which builds below
# build/plain, so the two kinds of binary never share a folder.
COVERAGE ?= 1
BUILD    ?= $(if $(filter 1,$(COVERAGE)),build,build/plain)
RTL_ROOT ?= rtl
VENV     ?= build/venv
PYTHON   := $(VENV)/bin/python

UNITS      := ingress shaper coinc feat bnn anom hist tlm cfg scrub sel sys
UNIT_LISTS := $(wildcard $(foreach unit,$(UNITS),$(RTL_ROOT)/$(unit)/$(unit).f))
LINT_UNITS := $(basename $(notdir $(UNIT_LISTS)))

TOP_LIST      := $(RTL_ROOT)/brn_top.f
TOP_SYN_LIST  := $(RTL_ROOT)/brn_top_syn.f
CHECKER_LIST  := $(RTL_ROOT)/brn_checkers.f
LIB_LIST      := $(RTL_ROOT)/lib/lib.f
LINT_WAIVERS  := $(RTL_ROOT)/lint_waivers.vlt
KNOWN_FAILS   := dv/known_failures.txt

# One module per file, so the library modules are the file names of lib.f.
LIB_MODULES := $(basename $(notdir $(filter %.v,$(shell sed 's@//.*@@' $(LIB_LIST) 2>/dev/null))))

# ---- Python packages --------------------------------------------------------

PY_PACKAGES := numpy==2.4.6 onnx==1.24.0 onnxruntime==1.32.0

.PHONY: all venv
all: lint test elab

venv: $(VENV)/.installed

$(VENV)/.installed:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --no-input --disable-pip-version-check --no-cache-dir $(PY_PACKAGES)
	$(PYTHON) -c 'import numpy, onnx, onnxruntime'
	touch $@

# ---- Lint -------------------------------------------------------------------

# RTL files (.v) are read as Verilog-2005 and checkers (.sv) as SystemVerilog.
VERILATOR_LINT := verilator --lint-only --quiet -Wall +1364-2005ext+v $(LINT_WAIVERS)
SLANG_LINT     := slang --quiet -Werror --map-keyword-version '1364-2005+.../*.v'

# The synthesis build also reads the PDK models of the SRAM macros and cells. The
# synthesis, layout and timing scripts read PDK_ROOT from the environment, so a
# shell without it still gets the default.
PDK_ROOT     ?= /opt/pdk
export PDK_ROOT
PDK_MODELS   := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SRAM_DIR     := $(PDK_MODELS)/sg13g2_sram/verilog
SRAM_CORES   := $(wildcard $(SRAM_DIR)/RM_IHPSG13_*behavioral*.v)
CELL_MODELS  := $(addprefix $(PDK_MODELS)/sg13g2_stdcell/verilog/,sg13g2_udp.v sg13g2_stdcell.v)
SRAM_MODELS  := --timescale 1ns/1ps +define+FUNCTIONAL -y $(SRAM_DIR) +libext+.v \
                $(addprefix -v ,$(SRAM_CORES))

LINT_TARGETS := lint-top lint-syn lint-lib $(addprefix lint-,$(LINT_UNITS))

.PHONY: $(LINT_TARGETS)

lint-top:
	$(VERILATOR_LINT) --top-module brn_top -f $(TOP_LIST) -f $(CHECKER_LIST)
	$(SLANG_LINT) --top brn_top -f $(TOP_LIST) -f $(CHECKER_LIST)

# slang refuses the specify blocks of the cell models, so it leaves the cells
# unknown and Verilator alone checks their pins.
lint-syn:
	@test -n "$(SRAM_CORES)" || { echo "error: no SRAM models in $(SRAM_DIR)"; exit 1; }
	$(VERILATOR_LINT) --top-module brn_top $(SRAM_MODELS) $(addprefix -v ,$(CELL_MODELS)) -f $(TOP_SYN_LIST)
	$(SLANG_LINT) --top brn_top --suppress-warnings '$(PDK_MODELS)/*' --ignore-unknown-modules \
	  $(SRAM_MODELS) -f $(TOP_SYN_LIST)

lint-lib:
	@test -n "$(LIB_MODULES)" || { echo "error: no modules found in $(LIB_LIST)"; exit 1; }
	@for module in $(LIB_MODULES); do \
	  echo "$(VERILATOR_LINT) --top-module $$module +incdir+$(RTL_ROOT)/include -f $(LIB_LIST)"; \
	  $(VERILATOR_LINT) --top-module $$module +incdir+$(RTL_ROOT)/include -f $(LIB_LIST); \
	done
	$(SLANG_LINT) +incdir+$(RTL_ROOT)/include -f $(LIB_LIST)

$(addprefix lint-,$(LINT_UNITS)): lint-%:
	$(VERILATOR_LINT) --top-module brn_$* +incdir+$(RTL_ROOT)/include -f $(LIB_LIST) -f $(RTL_ROOT)/$*/$*.f
	$(SLANG_LINT) --top brn_$* +incdir+$(RTL_ROOT)/include -f $(LIB_LIST) -f $(RTL_ROOT)/$*/$*.f

# ---- Tests ------------------------------------------------------------------

# Every test binary is verilated from the C++ harness and the file lists given,
# with assertions on and a random start state.
VERILATOR_TEST_FLAGS := --cc --exe --quiet --assert --x-assign unique --x-initial unique \
                        -CFLAGS -I$(CURDIR)/dv/common -CFLAGS -I$(CURDIR)/dv/model \
                        -CFLAGS -fmacro-prefix-map=$(CURDIR)/= -LDFLAGS -lz
TEST_PLUSARGS        := +verilator+rand+reset+2 +verilator+seed+1
TEST_TIMEOUT         ?= 1200
TEST_ARGS            ?=
VERILATOR            ?= verilator
VERILATE_BUILD       ?=

# The unit-test models are compiled by their generated makefiles with these levels.
# The start-up code (OPT_SLOW) is left unoptimised, as Verilator has it, because it
# runs once a model and took most of the compile time at -O2. The unit runs are short,
# and at -O1 they took at most a few percent longer for half the compile time.
UNIT_OPT       ?= -O1
UNIT_MODEL_OPT  = OPT_FAST=$(UNIT_OPT) OPT_GLOBAL=-O2

# Every test.mk verilates through $(VERILATOR), so the coverage options reach every
# registered test without changes to its file. The checkers keep their cover points
# but get no line or branch counters.
COVERAGE_FLAGS := --coverage-line --coverage-user $(CURDIR)/dv/coverage/coverage.vlt
VERILATOR_BASE := $(VERILATOR)
ifeq ($(COVERAGE),1)
override VERILATOR := $(VERILATOR) $(COVERAGE_FLAGS)
endif

# The brn_top models count the cover points only. Line counters took 60 % of a
# top-level case's processor time, and the unit tests alone reach the same line and
# branch figures, because brn_top itself is wiring.
TOP_COVERAGE_FLAGS := --coverage-user $(CURDIR)/dv/coverage/coverage.vlt
TOP_VERILATOR      := $(VERILATOR_BASE) $(if $(filter 1,$(COVERAGE)),$(TOP_COVERAGE_FLAGS))

# The many test and mutant builds compile the same runtime files, so they share
# a compiler cache where ccache is installed.
export OBJCACHE   ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache

# $(call verilated_test,TARGET,TOP,FILE_LISTS,CPP_SOURCES,EXTRA)
# defines build-TARGET, which verilates and compiles the binary, and TARGET, which
# runs it. EXTRA takes further options and Verilog files (harness, checkers).
define verilated_test
.PHONY: build-$(1) $(1)
build-$(1):
	@mkdir -p $(BUILD)/test/$(1)
	$$(VERILATOR) $$(VERILATE_BUILD) $(VERILATOR_TEST_FLAGS) $(5) --top-module $(2) \
	  --Mdir $(BUILD)/test/$(1) -o $(1) +incdir+$(RTL_ROOT)/include $(addprefix -f ,$(3)) $(abspath $(4))
	+$$(MAKE) -s --no-print-directory -C $(BUILD)/test/$(1) -f V$(2).mk $$(UNIT_MODEL_OPT)

$(1): build-$(1)
	timeout $(TEST_TIMEOUT) $(BUILD)/test/$(1)/$(1) $(TEST_PLUSARGS) $(TEST_ARGS)
endef

# Each test.mk adds its targets to UNIT_TESTS or TOP_TESTS. A target prints the
# PASS and FAIL lines of its binaries and fails if one failed. It reads the RTL
# from $(RTL_ROOT), verilates with $(VERILATOR) and writes only below $(BUILD), so
# mutant and simulator runs can redirect all three.
UNIT_TESTS :=
TOP_TESTS  :=
LINT_EXTRA :=

# $(call read_cases,TARGET) gives the cases listed in $(CASE_DIR)/TARGET.txt, one a
# line, with '#' comments. The summary fails a listed case that printed no result.
CASE_DIR   := dv/tests/cases
read_cases = $(or $(shell sed -e 's/\#.*//' $(CASE_DIR)/$(1).txt),$(error no cases in $(CASE_DIR)/$(1).txt))

-include $(sort $(wildcard dv/unit/*/test.mk))
-include $(sort $(wildcard dv/top/*.mk))
include dv/tests/test.mk
ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS)

# A top-level case is stopped after 1,200 s. The measurements outside make test set
# longer limits of their own.
$(TOP_TESTS): TEST_TIMEOUT = 1200
RESULTS   := $(BUILD)/results

# A test.mk may add lint runs of its own, such as other parameter sets, to LINT_EXTRA.
.PHONY: lint
lint: $(LINT_TARGETS) $(LINT_EXTRA)
	@echo "lint passed: $(LINT_TARGETS:lint-%=%) $(LINT_EXTRA)"

# record-test-TARGET and record-sim-TARGET keep the output, exit status and
# seconds of a run, and in TARGET.cpu the processor seconds (user and system) of
# everything the run started, builds included. The instrumented binaries of a
# recorded test write their counts to a folder of the target's own, emptied first.
# Simulator runs get folders apart, so that they never empty the counts of make test.
COVERAGE_DATA := $(BUILD)/coverage/data

# $(call record_run,KIND,PREFIX,COUNT_FOLDER)
define record_run
record-$(1)-%:
	@mkdir -p $(RESULTS)/$(1)
	@rm -rf $(3)/$$*
	@status=0; start=$$$$(date +%s); TIMEFORMAT='%U %S'; \
	{ time BRN_COVERAGE_DIR=$(abspath $(3))/$$* \
	  $$(MAKE) --no-print-directory $(2)$$* > $(RESULTS)/$(1)/$$*.log 2>&1 || status=$$$$?; } \
	  2> $(RESULTS)/$(1)/$$*.cpu; \
	echo $$$$status $$$$(( $$$$(date +%s) - start )) > $(RESULTS)/$(1)/$$*.rc; \
	cat $(RESULTS)/$(1)/$$*.log
endef

$(eval $(call record_run,test,,$(COVERAGE_DATA)))
$(eval $(call record_run,sim,sim-,$(BUILD)/sim/coverage))

# record-run-TARGET keeps the same files for a target outside make test and make
# formal (synth-tmr, test-netlist, a measurement), so the review results can read it.
$(eval $(call record_run,run,,$(COVERAGE_DATA)))

.PHONY: test
test: | $(VENV)/.installed
	@test -n "$(strip $(ALL_TESTS))" || { echo "error: no test is registered"; exit 1; }
	@rm -rf $(RESULTS)/test $(COVERAGE_DATA)
	+@$(MAKE) --no-print-directory --output-sync=target $(addprefix record-test-,$(ALL_TESTS))
	@python3 scripts/test_summary.py --dir $(RESULTS)/test --known $(KNOWN_FAILS) --cases $(CASE_DIR) --slowest 15 $(ALL_TESTS)

# ---- Coverage ---------------------------------------------------------------

# make coverage merges the counts that make test left and runs only the test
# targets that have no recorded result. The cover points of the test plan are the
# labelled cover properties of the brn_cover_* checkers.
COVERAGE_MERGED     := $(BUILD)/coverage/merged.dat
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv
COVER_CHECKERS      := $(sort $(wildcard $(RTL_ROOT)/checkers/brn_cover_*.sv))

.PHONY: coverage
coverage: | $(VENV)/.installed
	@test "$(COVERAGE)" = 1 || { echo "error: make coverage needs the instrumented build (COVERAGE=1)"; exit 1; }
	@missing=$$(for target in $(ALL_TESTS); do test -f $(RESULTS)/test/$$target.rc || echo $$target; done); \
	if [ -n "$$missing" ]; then \
	  echo "coverage: running $$(echo $$missing)"; \
	  $(MAKE) --no-print-directory --output-sync=target $$(printf 'record-test-%s ' $$missing) > /dev/null || true; \
	  python3 scripts/test_summary.py --dir $(RESULTS)/test --known $(KNOWN_FAILS) --cases $(CASE_DIR) $$missing || true; \
	fi
	python3 scripts/coverage.py --data $(COVERAGE_DATA) --merged $(COVERAGE_MERGED) --list $(TOP_LIST) \
	  --include $(RTL_ROOT)/include --exclusions $(COVERAGE_EXCLUSIONS) --covers $(COVER_CHECKERS)

# ---- Review record ----------------------------------------------------------

# The result of every target and case that the review tables name as covering a
# finding, read from the records of make test, make formal, record-run-TARGET and the
# measurement targets. Run it after those, because it runs nothing itself.
REVIEW_RESULTS := doc/review_results.rst

.PHONY: review-results
review-results:
	python3 scripts/review_results.py --review doc/design_review.rst --out $(REVIEW_RESULTS) --rtl $(RTL_ROOT) \
	  $(addprefix --results ,$(RESULTS)/test $(RESULTS)/formal $(RESULTS)/run $(BUILD)/test)

# ---- Tool steps -------------------------------------------------------------

# The register count and the unit-by-unit equivalence check read the elaborated
# RTL, independently of synthesis: the triplicated registers and their widths, and
# the parameters that brn_top gives each unit.
ELAB_AST    := $(BUILD)/ast/brn_top.json
TMR_DIR     := $(BUILD)/tmr
UNIT_PARAMS := $(BUILD)/ast/units.txt

$(ELAB_AST): $(TOP_SYN_LIST) $(wildcard $(RTL_ROOT)/*/*.v $(RTL_ROOT)/*/*/*.v $(RTL_ROOT)/include/*.vh $(RTL_ROOT)/*/*.f)
	@mkdir -p $(dir $@)
	slang --quiet --top brn_top --ignore-unknown-modules --disable-instance-caching \
	  --map-keyword-version '1364-2005+.../*.v' -f $(TOP_SYN_LIST) --ast-json $@

$(TMR_DIR)/instances.tsv: scripts/tmr_list.py $(ELAB_AST)
	@mkdir -p $(TMR_DIR)
	python3 scripts/tmr_list.py $(ELAB_AST) -o $@

$(UNIT_PARAMS): scripts/unit_params.py $(ELAB_AST)
	python3 scripts/unit_params.py $(ELAB_AST) -o $@

# The commands of elaboration, synthesis and simulator runs are kept in tools/.
include tools/tools.mk

.PHONY: elab synth sim synth-tmr pnr pnr-units pnr-table
elab: tool-elab

synth: tool-synth

synth-tmr: $(TMR_DIR)/instances.tsv
	+@$(MAKE) --no-print-directory tool-tmr-count

# make sim runs the targets of SIM_TESTS (tools/tools.mk), the registered tests that
# build a model of the design, each through sim-TARGET.
sim:
	@test -n "$(strip $(SIM_TESTS))" || { echo "error: no test is registered for the simulator"; exit 1; }
	@rm -rf $(RESULTS)/sim
	+@$(MAKE) --no-print-directory --output-sync=target $(addprefix record-sim-,$(SIM_TESTS))
	@python3 scripts/test_summary.py --dir $(RESULTS)/sim --known $(KNOWN_FAILS) --cases $(CASE_DIR) $(SIM_TESTS)

# ---- Layout -----------------------------------------------------------------

# The block is past the size that is laid out whole, so each unit is laid out on
# its own from the synthesized netlist, one config and one SDC (syn/pnr). The
# table reads the flow's reports and fails a row with a missing report or value.
PNR_UNITS ?= $(LINT_UNITS)

pnr: synth
	+@$(MAKE) --no-print-directory pnr-units

pnr-units:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-table || status=1; \
	exit $$status

pnr-%:
	+@$(MAKE) --no-print-directory tool-pnr-$*

pnr-table:
	python3 syn/pnr/pnr_table.py --build $(BUILD)/pnr $(PNR_UNITS)

# Paths from an input to an output of a unit that pass no register, timed by
# OpenSTA on each unit's module of the synthesized netlist at both corners. A
# unit whose module or report is missing fails the target.
PORT_PATHS_DIR := $(BUILD)/port_paths

.PHONY: port-paths
port-paths:
	@test -s $(BUILD)/synth/brn_top.v || { echo "error: no netlist in $(BUILD)/synth; run make synth first"; exit 1; }
	@mkdir -p $(PORT_PATHS_DIR)
	@status=0; for unit in $(PNR_UNITS); do \
	  awk -v top=brn_$$unit '/^module /{ keep = ($$2 == top || index($$2, top "(") == 1) } keep' \
	    $(BUILD)/synth/brn_top.v > $(PORT_PATHS_DIR)/brn_$$unit.v; \
	  rm -f $(PORT_PATHS_DIR)/brn_$$unit.rpt; \
	  DESIGN_NAME=brn_$$unit UNIT_NETLIST=$(PORT_PATHS_DIR)/brn_$$unit.v REPORT=$(PORT_PATHS_DIR)/brn_$$unit.rpt \
	    sta -no_splash -exit syn/pnr/port_paths.tcl > $(PORT_PATHS_DIR)/brn_$$unit.log 2>&1 || status=1; \
	  if grep -q '^pairs ' $(PORT_PATHS_DIR)/brn_$$unit.rpt 2>/dev/null; then \
	    echo "brn_$$unit: $$(awk '/^pairs / { print $$2 }' $(PORT_PATHS_DIR)/brn_$$unit.rpt) input-output port pairs"; \
	  else \
	    echo "error: no report for brn_$$unit, see $(PORT_PATHS_DIR)/brn_$$unit.log"; status=1; \
	  fi; \
	done; exit $$status

# The same listing on the routed netlists of make pnr, timed with their extracted wires
PORT_PATHS_ROUTED_DIR := $(BUILD)/port_paths_routed
routed_result = $(BUILD)/pnr/$(1)/results/ihp-sg13g2/brn_$(1)/base

.PHONY: port-paths-routed
port-paths-routed:
	@mkdir -p $(PORT_PATHS_ROUTED_DIR)
	@status=0; for unit in $(PNR_UNITS); do \
	  result=$(call routed_result,$$unit); \
	  rm -f $(PORT_PATHS_ROUTED_DIR)/brn_$$unit.rpt; \
	  if [ ! -s $$result/6_final.v ] || [ ! -s $$result/6_final.spef ]; then \
	    echo "error: no routed netlist or extracted wires of brn_$$unit in $$result"; status=1; continue; \
	  fi; \
	  DESIGN_NAME=brn_$$unit UNIT_NETLIST=$$result/6_final.v UNIT_SPEF=$$result/6_final.spef \
	    REPORT=$(PORT_PATHS_ROUTED_DIR)/brn_$$unit.rpt \
	    sta -no_splash -exit syn/pnr/port_paths.tcl > $(PORT_PATHS_ROUTED_DIR)/brn_$$unit.log 2>&1 || status=1; \
	  if grep -q '^pairs ' $(PORT_PATHS_ROUTED_DIR)/brn_$$unit.rpt 2>/dev/null; then \
	    echo "brn_$$unit: $$(awk '/^pairs / { print $$2 }' $(PORT_PATHS_ROUTED_DIR)/brn_$$unit.rpt) input-output port pairs"; \
	  else \
	    echo "error: no report for brn_$$unit, see $(PORT_PATHS_ROUTED_DIR)/brn_$$unit.log"; status=1; \
	  fi; \
	done; exit $$status

# The clock pin of every unit in brn_top of the synthesized netlist, against the
# clock table of brn_unit.sdc, and the clock tree of each routed gated unit with
# its extracted wires: the gate path from clk_free to the vote of u_gate and the
# clock latency at the registers, at both corners with the PDK's and the layout
# flow's cell libraries. A missing layout, run or figure fails the target.
GATE_LATENCY_DIR := $(BUILD)/gate_latency
GATED_UNITS      := feat bnn anom hist tlm cfg
GATE_CORNERS     := slow fast
GATE_LIBRARIES   := pdk flow

.PHONY: gate-latency
gate-latency:
	@test -s $(BUILD)/synth/brn_top.v || { echo "error: no netlist in $(BUILD)/synth; run make synth first"; exit 1; }
	@rm -rf $(GATE_LATENCY_DIR)
	@mkdir -p $(GATE_LATENCY_DIR)
	@touch $(GATE_LATENCY_DIR)/rows.txt
	@awk '/^module /{ keep = ($$2 == "brn_top" || index($$2, "brn_top(") == 1) } keep' \
	  $(BUILD)/synth/brn_top.v > $(GATE_LATENCY_DIR)/brn_top.v
	@status=0; report=$(GATE_LATENCY_DIR)/clock_pins.txt; \
	CHECK=pins TOP_NETLIST=$(GATE_LATENCY_DIR)/brn_top.v GATED_UNITS="$(GATED_UNITS)" REPORT=$$report \
	  sta -no_splash -exit syn/pnr/gate_latency.tcl > $(GATE_LATENCY_DIR)/clock_pins.log 2>&1 || status=1; \
	if [ -s $$report ]; then cat $$report; else echo "error: no report, see $(GATE_LATENCY_DIR)/clock_pins.log"; fi; \
	grep -q '^clock pins passed$$' $$report 2>/dev/null || status=1; \
	for unit in $(GATED_UNITS); do \
	  result=$(call routed_result,$$unit); \
	  if [ ! -s $$result/6_final.v ] || [ ! -s $$result/6_final.spef ]; then \
	    echo "error: no routed netlist or extracted wires of brn_$$unit in $$result"; status=1; continue; \
	  fi; \
	  for libraries in $(GATE_LIBRARIES); do \
	    for corner in $(GATE_CORNERS); do \
	      run=$(GATE_LATENCY_DIR)/brn_$${unit}_$${corner}_$$libraries; \
	      CHECK=tree DESIGN_NAME=brn_$$unit UNIT_NETLIST=$$result/6_final.v UNIT_SPEF=$$result/6_final.spef \
	        CORNER=$$corner LIBRARIES=$$libraries PDK_ROOT=$(PDK_ROOT) FLOW_HOME=$(FLOW_HOME) REPORT=$$run.txt \
	        sta -no_splash -exit syn/pnr/gate_latency.tcl > $$run.log 2>&1 || status=1; \
	      grep -h '^row ' $$run.txt >> $(GATE_LATENCY_DIR)/rows.txt 2>/dev/null || true; \
	      if ! grep -q '^gate-latency passed$$' $$run.txt 2>/dev/null; then \
	        grep -h '^error' $$run.txt 2>/dev/null || true; \
	        echo "error: brn_$$unit, $$corner corner, $$libraries libraries failed, see $$run.log"; status=1; \
	      fi; \
	    done; \
	  done; \
	done; \
	table=$(GATE_LATENCY_DIR)/table.txt; \
	{ printf '%-10s %-6s %-9s %8s %8s %9s %8s %8s %6s %8s %8s\n' unit corner libraries gate_min gate_max \
	    registers reg_min reg_max free free_min free_max; \
	  awk '{ $$1 = ""; print }' $(GATE_LATENCY_DIR)/rows.txt | \
	    xargs -r -n 11 printf '%-10s %-6s %-9s %8s %8s %9s %8s %8s %6s %8s %8s\n'; } > $$table; \
	echo; echo "gated clock trees, rising edge from clk_free, ns"; cat $$table; \
	expected=$$(( $(words $(GATED_UNITS)) * $(words $(GATE_CORNERS)) * $(words $(GATE_LIBRARIES)) )); \
	awk -v expected=$$expected 'function number(text) { return text ~ /^[0-9]+\.[0-9]+$$/ } \
	  NR > 1 { rows++; \
	    if (!number($$4) || !number($$5) || $$6 + 0 < 1 || !number($$7) || !number($$8) || \
	        ($$9 > 0 && (!number($$10) || !number($$11))) || ($$9 == 0 && ($$10 != "-" || $$11 != "-"))) { \
	      print "error: figures of " $$1 " at " $$2 " with " $$3 " cannot be read"; bad = 1 } } \
	  END { if (rows != expected) { print "error: " rows + 0 " rows of " expected; bad = 1 } exit bad }' $$table || status=1; \
	test $$status = 0 || { echo "error: gate-latency failed, see $(GATE_LATENCY_DIR)"; exit 1; }; \
	echo "gate-latency passed: clock pins of $$(grep -c ' ok$$' $(GATE_LATENCY_DIR)/clock_pins.txt) units, $$expected trees timed"

# ---- Formal proofs ----------------------------------------------------------

# Each dv/formal/*/formal.mk adds a target to FORMAL_TARGETS that fails unless
# the prover reports a pass.
FORMAL_TARGETS :=
-include $(sort $(wildcard dv/formal/*/formal.mk))

.PHONY: formal
# record-proof-TARGET keeps the log, exit status and seconds of one proof target and
# adds a PASS line only when the target passed, so the summary counts a failed or
# undecided proof as a failure and checks it against the known failures.
record-proof-%:
	@mkdir -p $(RESULTS)/formal
	@status=0; start=$$(date +%s); \
	$(MAKE) --no-print-directory $* > $(RESULTS)/formal/$*.log 2>&1 || status=$$?; \
	if [ $$status = 0 ]; then echo "PASS proof" >> $(RESULTS)/formal/$*.log; fi; \
	echo $$status $$(( $$(date +%s) - start )) > $(RESULTS)/formal/$*.rc; \
	cat $(RESULTS)/formal/$*.log

formal:
	@test -n "$(strip $(FORMAL_TARGETS))" || { echo "error: no proof is registered"; exit 1; }
	@rm -rf $(RESULTS)/formal
	+@$(MAKE) --no-print-directory --output-sync=target $(addprefix record-proof-,$(FORMAL_TARGETS))
	@python3 scripts/test_summary.py --dir $(RESULTS)/formal --known $(KNOWN_FAILS) $(FORMAL_TARGETS)

# ---- Mutants ----------------------------------------------------------------

# A test that passed in the last make test of the same sources is not run again as
# its mutants' baseline. MUTANTS_WAIT gives the seconds to wait for a make test that
# runs side by side to record each test, after which the runner makes its own baseline.
MUTANTS_WAIT ?= 0
MUTANTS_JOBS ?= $(shell nproc)

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --results $(RESULTS)/test \
	  --wait $(MUTANTS_WAIT) --jobs $(MUTANTS_JOBS) --venv $(VENV)

# ---- Formatting -------------------------------------------------------------

.PHONY: format-check
# The formatter verifies one file a call, so each file is checked on its own and
# every file that needs formatting is listed before the target fails. A file it
# cannot parse is echoed with exit 0, so any message on stderr also fails the file.
format-check:
	@files=$$(find $(RTL_ROOT) \( -name '*.v' -o -name '*.sv' -o -name '*.vh' \) | sort); \
	test -n "$$files" || { echo "error: no RTL files under $(RTL_ROOT)"; exit 1; }; \
	count=0; bad=0; \
	for file in $$files; do \
	  count=$$((count + 1)); \
	  status=0; \
	  message=$$(verible-verilog-format --verify "$$file" 2>&1 >/dev/null) || status=$$?; \
	  if [ $$status -ne 0 ] || [ -n "$$message" ]; then echo "$${message:-$$file: exit $$status}"; bad=$$((bad + 1)); fi; \
	done; \
	if [ $$bad -ne 0 ]; then echo "format-check failed: $$bad of $$count files"; exit 1; fi; \
	echo "format-check passed: $$count files"

.PHONY: clean
clean:
	rm -rf $(BUILD)
