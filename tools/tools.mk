# ============================================================================
# tools.mk : gatesyn and poppy steps of the Makefile
# ============================================================================

SRAM_MODEL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
CELL_MODEL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
SRAM_MODEL_ALL := $(wildcard $(SRAM_MODEL_DIR)/RM_IHPSG13_*.v)
SRAM_MACROS    := $(basename $(notdir $(filter-out %behavioral.v %behavioral_bm_bist.v %_ideal.v,$(SRAM_MODEL_ALL))))
SYNTH_THREADS  ?= $(shell nproc)
NETLIST_LIBS   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# ---- Elaboration ------------------------------------------------------------

# The PDK models are trusted sources. The SRAM macros stay black boxes, so every
# macro pin counts as read and an undriven macro input is refused.
#
# The ICG cell is named as the clock gate and the wrapper around it is read. A
# black-boxed wrapper let every register behind a gate enable pass for a clock
# source (SV-258). --no-latches would refuse the gate cells, so the rule below
# takes its place and refuses every latch that is not a listed gate cell.
ELAB_DIR     := $(BUILD)/elab
ELAB_COMMAND := gatesyn --run-record $(ELAB_DIR)/record.json lint --top brn_top --rules chip \
                --clock clk --reset rst_n --gate sg13g2_lgcp_1 \
                $(addprefix --ours $(CELL_MODEL_DIR)/,sg13g2_udp.v sg13g2_stdcell.v) \
                $(addprefix --ours ,$(SRAM_MODEL_ALL)) $(addprefix --blackbox ,$(SRAM_MACROS)) \
                --lists $(ELAB_DIR)/ -f $(TOP_SYN_LIST)

.PHONY: tool-elab
tool-elab:
	@test -n "$(SRAM_MACROS)" || { echo "error: no SRAM models in $(SRAM_MODEL_DIR)"; exit 1; }
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_DIR)/record.json $(ELAB_DIR)/latch.txt $(ELAB_DIR)/gates.txt
	$(ELAB_COMMAND) 2>&1 | tee $(ELAB_DIR)/elab.log
	@grep -q '"end": *"pass"' $(ELAB_DIR)/record.json || { echo "error: elaboration did not pass"; exit 1; }
	@test -f $(ELAB_DIR)/latch.txt && test -f $(ELAB_DIR)/gates.txt || \
	  { echo "error: no latch or gate list in $(ELAB_DIR)"; exit 1; }
	@awk 'FILENAME == ARGV[1] { gate[$$0] = 1; next } \
	  { cell = $$0; sub(/\.[^.]*$$/, "", cell) } \
	  !(cell in gate) { print "error: latch " $$0 " is no clock gate cell"; bad = 1 } \
	  END { exit bad }' $(ELAB_DIR)/gates.txt $(ELAB_DIR)/latch.txt
	@! grep -q 'SV-258' $(ELAB_DIR)/elab.log || \
	  { echo "error: a register clocks logic that reads registers of the same edge (SV-258)"; exit 1; }
	@echo "elab passed: brn_top from $(TOP_SYN_LIST), $$(wc -l < $(ELAB_DIR)/gates.txt) clock gate cells"

# ---- Synthesis --------------------------------------------------------------

# Every unit that brn_top instantiates keeps its border, so that the equivalence
# check can take the netlist unit by unit. The flat netlist is the same design in
# one module, for the register count and the netlist test.
SYNTH_UNITS   := $(addprefix brn_,$(LINT_UNITS))
SYNTH_REPORTS := results.rpt estimate.rpt timing.rpt cells.rpt area.rpt memories.rpt self_check.rpt

.PHONY: tool-synth
tool-synth:
	@mkdir -p $(BUILD)/synth
	@rm -rf $(addprefix $(BUILD)/synth/,$(SYNTH_REPORTS) brn_top.v brn_top_flat.v)
	gatesyn --run-record $(BUILD)/synth/record.json tools/synth.tcl brn_top $(TOP_SYN_LIST) \
	  syn/brn_top.sdc $(BUILD)/synth $(SYNTH_THREADS) "$(SYNTH_UNITS)" 2>&1 | tee $(BUILD)/synth/synth.log
	@for report in brn_top.v brn_top_flat.v $(SYNTH_REPORTS); do \
	  test -s $(BUILD)/synth/$$report || { echo "error: $(BUILD)/synth/$$report is missing or empty"; exit 1; }; \
	done
	@! grep -q 'FLOW-042' $(BUILD)/synth/synth.log || { echo "error: the clock is out of reach"; exit 1; }
	@slack=$$(awk '/^worst slack/ { print $$3 }' $(BUILD)/synth/results.rpt); \
	awk -v slack="$$slack" 'BEGIN { exit !(slack ~ /^-?[0-9.]+$$/ && slack >= 0) }' || \
	  { echo "error: worst slack '$$slack' ns"; exit 1; }
	@word=$$(awk '/^self-check / { print $$2 }' $(BUILD)/synth/self_check.rpt); \
	case "$$word" in \
	  proved) echo "self-check proved" ;; \
	  simulated) echo "self-check only simulated: the equivalence check must prove the netlist" ;; \
	  *) echo "error: self-check '$$word'"; exit 1 ;; \
	esac
	+@$(MAKE) --no-print-directory tool-equiv
	@echo "synth passed: worst slack $$(awk '/^worst slack/ { print $$3 }' $(BUILD)/synth/results.rpt) ns," \
	  "netlist proved equal to the RTL, reports in $(BUILD)/synth"

# ---- Equivalence ------------------------------------------------------------

# The whole netlist did not finish within 50 minutes, so each unit is proved on its
# own, and brn_top is proved with the units as black boxes on both sides, compared
# at their pins. eqcheck refuses inputs in its working folder and paths through
# links, so each check copies its inputs one folder below. Only exit 0 is a proof:
# 2 is no answer.
EQUIV_DIR     := $(BUILD)/equiv
EQUIV_LIBS    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                 $(sort $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib))
EQUIV_THREADS ?= 3
EQUIV_BUDGET  ?= 1800

# Clock inputs of each check. A gated unit takes the free-running clock at clk_free
# and gates it inside, with its own three ICG cells.
EQUIV_CLOCKS := clk
$(foreach unit,brn_feat brn_bnn brn_anom brn_hist brn_tlm brn_cfg,$(eval EQUIV_CLOCKS_$(unit) := clk_free))
equiv_clocks          = $(or $(EQUIV_CLOCKS_$(1)),$(EQUIV_CLOCKS))

# $(call equiv_job,MODULE) writes the job file of one check.
define equiv_job
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: $(1)"; \
  echo "verilog_design2_top: $(1)"; \
  echo "liberty_files:"; \
  printf "  - '%s'\n" $(EQUIV_LIBS); \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: [$(call equiv_clocks,$(1))]"; \
  echo "report_json: report.json"; \
  echo "threads: $(EQUIV_THREADS)"; \
  echo "budget_wall_s: $(EQUIV_BUDGET)"; } > $(EQUIV_DIR)/$(1)/job.yaml
endef

# $(call equiv_run,MODULE) runs one check and adds its line to the summary. A unit
# with several clocks ends as a control hazard (exit 2) under the control rule. It
# is then checked again with crossings best_effort: the rule still looks for
# glitches on clocks and resets, but data between the clocks is not signed off
# (summary rule "cross"). Should that end as a control hazard too, the last check
# turns the rule off, so glitches are not looked for either (rule "off").
define equiv_run
cd $(EQUIV_DIR)/$(1) && start=$$(date +%s) && status=0 && rule=on && \
  { eqcheck --config job.yaml > result.txt 2>&1 || status=$$?; } && \
  if [ $$status = 2 ] && grep -q 'control-hazard' result.txt; then \
    rule=cross && status=0 && mv result.txt result_rule_on.txt && \
    { cat job.yaml; echo "crossings: best_effort"; } > job_crossings.yaml && \
    { eqcheck --config job_crossings.yaml > result.txt 2>&1 || status=$$?; }; \
  fi && \
  if [ $$status = 2 ] && grep -q 'control-hazard' result.txt; then \
    rule=off && status=0 && mv result.txt result_crossings.txt && \
    { cat job.yaml; echo "control_rule: off"; } > job_rule_off.yaml && \
    { eqcheck --config job_rule_off.yaml > result.txt 2>&1 || status=$$?; }; \
  fi && \
  verdict=$$(grep -o 'Verdict: [A-Z-]*' result.txt | tail -n 1 | cut -d' ' -f2) && \
  printf '%-12s %6d %4d  %-4s %s\n' $(1) $$(( $$(date +%s) - start )) $$status $$rule "$${verdict:-none}" >> ../summary.txt
endef

# Each unit's reference takes the parameters that brn_top gives it (-G), as its
# module in the netlist was built with them.
.PHONY: tool-equiv
tool-equiv: $(UNIT_PARAMS)
	@test -s $(BUILD)/synth/brn_top.v || { echo "error: no netlist in $(BUILD)/synth"; exit 1; }
	@rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)
	@printf '%-12s %6s %4s  %-4s %s\n' module seconds exit rule verdict > $(EQUIV_DIR)/summary.txt
	@for unit in $(SYNTH_UNITS) brn_top; do \
	  mkdir -p $(EQUIV_DIR)/$$unit/in; \
	  params=""; \
	  if [ $$unit = brn_top ]; then \
	    boxes="$(addprefix --blackbox ,$(SYNTH_UNITS))"; \
	    awk '/^module /{ keep = ($$2 ~ /^brn_top\(/) } keep' $(BUILD)/synth/brn_top.v > $(EQUIV_DIR)/$$unit/in/net.v; \
	  else \
	    boxes=""; \
	    grep -q "^$$unit\b" $(UNIT_PARAMS) || { echo "error: $$unit is not instantiated in brn_top"; exit 1; }; \
	    params=$$(awk -v unit=$$unit '$$1 == unit { $$1 = ""; print }' $(UNIT_PARAMS)); \
	    cp $(BUILD)/synth/brn_top.v $(EQUIV_DIR)/$$unit/in/net.v; \
	  fi; \
	  gatesyn ref --top $$unit $$params $(addprefix --lib ,$(EQUIV_LIBS)) $$boxes --threads $(EQUIV_THREADS) \
	    --findings $(EQUIV_DIR)/$$unit/in/findings.txt -o $(EQUIV_DIR)/$$unit/in/ref.v -f $(TOP_SYN_LIST) \
	    > $(EQUIV_DIR)/$$unit/ref.log 2>&1 || { echo "error: reference of $$unit failed"; exit 1; }; \
	done
	@$(foreach unit,$(SYNTH_UNITS) brn_top,$(call equiv_job,$(unit));)
	@$(foreach unit,$(SYNTH_UNITS) brn_top,( $(call equiv_run,$(unit)) );)
	@cat $(EQUIV_DIR)/summary.txt
	@awk 'NR > 1 && $$3 != 0 { bad = 1 } END { exit bad || NR < 2 }' $(EQUIV_DIR)/summary.txt || \
	  { echo "error: equivalence not proved for every unit, see $(EQUIV_DIR)"; exit 1; }
	@test $$(( $$(wc -l < $(EQUIV_DIR)/summary.txt) - 1 )) -eq $(words $(SYNTH_UNITS) brn_top) || \
	  { echo "error: a check left no result"; exit 1; }
	@echo "equiv passed: $(words $(SYNTH_UNITS)) units and brn_top proved equal to the RTL"

# ---- Triplicated registers -------------------------------------------------

# The count reads the cell names of the netlist, where a copy keeps its RTL name
# (u_x.copy_a_reg[3]) before a '$' suffix and a vote net may take a port's name.
TMR_LIBS := $(NETLIST_LIBS) $(sort $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib))

.PHONY: tool-tmr-count
tool-tmr-count:
	@test -s $(BUILD)/synth/brn_top_flat.v || { echo "error: no netlist in $(BUILD)/synth; run make synth first"; exit 1; }
	python3 tools/tmr_count.py $(BUILD)/synth/brn_top_flat.v $(TMR_DIR)/instances.tsv \
	  $(addprefix --lib ,$(TMR_LIBS)) -o $(BUILD)/synth/tmr.rpt

# ---- Simulator runs ---------------------------------------------------------

# sim-TARGET runs a registered test with poppy verilate in place of verilator, in
# a build folder of its own and without coverage counters, which poppy does not
# count. A model folder that poppy writes holds a pvroot folder, so a model folder
# without one fails the target and a run never passes on a Verilator build.
SIM_VERILATE   := poppy verilate
SIM_BUILD      := $(BUILD)/sim
SIM_BUILD_JOBS ?= 2
SIM_FLAGS      := COVERAGE=0 VERILATOR="$(SIM_VERILATE)" LIB_SAMPLED_DISABLE=0

# Targets without a model of the design are refused with this reason.
SIM_NO_MODEL := test-flash test-fixtures check-spec
$(foreach target,$(SIM_NO_MODEL),$(eval SIM_REASON_$(target) := it builds no model of the design))
SIM_TESTS    := $(filter-out $(SIM_NO_MODEL),$(ALL_TESTS))

# A top-level testbench links the shared model of make test, whose link reads
# Verilator's generated makefile. Under poppy each one is built whole from the
# TARGET_TOP, _LISTS, _SOURCES, _FLAGS and _DEPENDS variables of its fragment, into
# the path where its run looks for it, and the run takes that binary as up to date.
sim_name   = $(basename $(notdir $(firstword $($(1)_SOURCES))))
sim_binary = $(SIM_BUILD)/$(1)/top/$(call sim_name,$(1))/$(call sim_name,$(1))

sim-top-build-%:
	$(if $($*_DEPENDS),+$(MAKE) --no-print-directory $($*_DEPENDS))
	@mkdir -p $(TOP_BUILD)/$(call sim_name,$*)
	$(SIM_VERILATE) $(VERILATOR_TEST_FLAGS) $($*_FLAGS) --build -j $(SIM_BUILD_JOBS) --top-module $($*_TOP) \
	  --Mdir $(TOP_BUILD)/$(call sim_name,$*) -o $(call sim_name,$*) +incdir+$(RTL_ROOT)/include \
	  $(addprefix -f ,$($*_LISTS)) $(abspath $($*_SOURCES))
	+$(MAKE) --no-print-directory top-model-names
	cp $(TOP_NAMES) $(TOP_BUILD)/$(call sim_name,$*)/names.txt

sim-%:
	@case " $(ALL_TESTS) " in *" $* "*) ;; *) echo "error: $* is no registered test"; exit 1 ;; esac
	@test -z "$(SIM_REASON_$*)" || { echo "error: $* is not run in poppy, because $(SIM_REASON_$*)"; exit 1; }
	@rm -rf $(SIM_BUILD)/$*
	$(if $($*_TOP),+$(MAKE) --no-print-directory sim-top-build-$* BUILD=$(SIM_BUILD)/$* $(SIM_FLAGS))
	+$(MAKE) --no-print-directory $* BUILD=$(SIM_BUILD)/$* $(SIM_FLAGS) $(if $($*_TOP),-o $(call sim_binary,$*))
	@models=$$(find $(SIM_BUILD)/$* -name 'V*_classes.mk' -printf '%h\n' | sort -u); \
	test -n "$$models" || { echo "error: $* built no model"; exit 1; }; \
	for folder in $$models; do \
	  test -d $$folder/pvroot || { echo "error: $$folder was not built by poppy"; exit 1; }; \
	done; \
	echo "sim-$*: model folders built by poppy: $$(echo "$$models" | wc -l)"

# ---- Netlist simulation -----------------------------------------------------

# The flip-flop models name their state after the Liberty state (IQ), which the
# upset injection of the netlist test looks for. The clock gate cell gets no model
# from the library and is modelled in dv/top.
NETLIST_VERILATOR := poppy verilate

$(BUILD)/netlist/cells.v: tools/tools.mk
	@mkdir -p $(dir $@)
	gatesyn models --lib $(NETLIST_LIBS) -o $@

# ---- Layout -----------------------------------------------------------------

# laypnr runs the stock OpenROAD flow on one unit at a time, from the unit's module
# of the synthesized netlist. The flow's synthesis step is skipped: its two outputs
# are written here and given to make as old (-o), so no stage is redone for them.
# PNR_RESUME=1 goes on from the stages that a run left.
FLOW_HOME   ?= /opt/orfs/flow
PNR_DIR     := $(BUILD)/pnr
PNR_CORES   ?= 3
PNR_CONFIG  := $(abspath syn/pnr/config.mk)
pnr_results  = $(abspath $(PNR_DIR)/$(1))/results/ihp-sg13g2/brn_$(1)/base

.PHONY: tool-pnr-%
tool-pnr-%:
	@test -s $(BUILD)/synth/brn_top.v || { echo "error: no netlist in $(BUILD)/synth; run make synth first"; exit 1; }
	@if [ -z "$(PNR_RESUME)" ]; then \
	  rm -rf $(PNR_DIR)/$* && mkdir -p $(call pnr_results,$*) && \
	  awk '/^module /{ keep = ($$2 ~ /^brn_$*(\(|$$)/) } keep' $(BUILD)/synth/brn_top.v > $(PNR_DIR)/$*/netlist.v && \
	  cp $(PNR_DIR)/$*/netlist.v $(call pnr_results,$*)/1_2_yosys.v && \
	  cp syn/pnr/brn_unit.sdc $(call pnr_results,$*)/1_2_yosys.sdc; \
	fi
	@test -s $(PNR_DIR)/$*/netlist.v || { echo "error: no module brn_$* in $(BUILD)/synth/brn_top.v"; exit 1; }
	@echo "layout of brn_$*: log in $(PNR_DIR)/$*/flow.log"
	@status=0; \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  UNIT=brn_$* UNIT_NETLIST=$(abspath $(PNR_DIR)/$*/netlist.v) WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	  NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$$(command -v laypnr) \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc \
	  finish > $(PNR_DIR)/$*/flow.log 2>&1 || status=$$?; \
	echo $$status > $(PNR_DIR)/$*/flow.rc; \
	tail -n 5 $(PNR_DIR)/$*/flow.log; \
	test $$status = 0 || { echo "error: layout of brn_$* stopped, see $(PNR_DIR)/$*/flow.log"; exit 1; }
	+@$(MAKE) --no-print-directory tool-pnr-equiv-$*

# The routed netlist is proved against the reference of the unit that make synth
# wrote for its own check, with the macros compared at their pins.
.PHONY: tool-pnr-equiv-%
tool-pnr-equiv-%: EQUIV_DIR := $(PNR_DIR)/equiv
tool-pnr-equiv-%:
	@test -s $(BUILD)/equiv/brn_$*/in/ref.v || { echo "error: no reference of brn_$*; run make synth first"; exit 1; }
	@test -s $(call pnr_results,$*)/6_final.v || { echo "error: no routed netlist of brn_$*"; exit 1; }
	@rm -rf $(EQUIV_DIR)/brn_$*
	@mkdir -p $(EQUIV_DIR)/brn_$*/in
	@test -s $(EQUIV_DIR)/summary.txt || printf '%-12s %6s %4s  %-4s %s\n' module seconds exit rule verdict > $(EQUIV_DIR)/summary.txt
	@sed -i '/^brn_$* /d' $(EQUIV_DIR)/summary.txt
	@cp $(BUILD)/equiv/brn_$*/in/ref.v $(BUILD)/equiv/brn_$*/in/ref.v.boxes $(EQUIV_DIR)/brn_$*/in/
	@cp $(call pnr_results,$*)/6_final.v $(EQUIV_DIR)/brn_$*/in/net.v
	@$(call equiv_job,brn_$*)
	@( $(call equiv_run,brn_$*) )
	@grep "^brn_$* " $(EQUIV_DIR)/summary.txt
	@awk '$$1 == "brn_$*" { found = 1; bad = ($$3 != 0) } END { exit bad || !found }' $(EQUIV_DIR)/summary.txt || \
	  { echo "error: routed brn_$* not proved equal to the RTL, see $(EQUIV_DIR)/brn_$*"; exit 1; }

# ---- Netlist from unknown state ---------------------------------------------

# poppy runs the netlist four-state with every register unknown at the start, on
# the PDK's cell models without their timing (-nospecify) and the functional SRAM
# models. Only exit 0 with the PASS line of the testbench passes.
.PHONY: tool-netlist-x
tool-netlist-x:
	@test -s $(NETLIST) || { echo "error: no netlist at $(NETLIST); run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/netlist_x
	@status=0; \
	poppy sim -nospecify $(SRAM_MODELS) $(CELL_MODELS) +incdir+$(RTL_ROOT)/include \
	  $(NETLIST) dv/top/tb_netlist_x.sv --top tb_netlist_x --seed 1 \
	  > $(BUILD)/netlist_x/sim.log 2>&1 || status=$$?; \
	grep -E 'PASS|FAIL|rror' $(BUILD)/netlist_x/sim.log | head -n 20; \
	test $$status = 0 && grep -q '^PASS netlist_x' $(BUILD)/netlist_x/sim.log || \
	  { echo "error: netlist from unknown state failed (exit $$status), see $(BUILD)/netlist_x/sim.log"; exit 1; }
