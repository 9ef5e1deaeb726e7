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
ELAB_COMMAND := gatesyn --run-record $(BUILD)/elab/record.json lint --top brn_top --rules chip \
                --no-latches --blackbox brn_clock_gate \
                $(addprefix --ours $(CELL_MODEL_DIR)/,sg13g2_udp.v sg13g2_stdcell.v) \
                $(addprefix --ours ,$(SRAM_MODEL_ALL)) $(addprefix --blackbox ,$(SRAM_MACROS)) \
                --lists $(BUILD)/elab/ -f $(TOP_SYN_LIST)

.PHONY: tool-elab
tool-elab:
	@test -n "$(SRAM_MACROS)" || { echo "error: no SRAM models in $(SRAM_MODEL_DIR)"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/record.json
	$(ELAB_COMMAND) 2>&1 | tee $(BUILD)/elab/elab.log
	@grep -q '"end": *"pass"' $(BUILD)/elab/record.json || { echo "error: elaboration did not pass"; exit 1; }
	@echo "elab passed: brn_top from $(TOP_SYN_LIST)"

# ---- Synthesis --------------------------------------------------------------

SYNTH_REPORTS := results.rpt estimate.rpt timing.rpt cells.rpt area.rpt memories.rpt self_check.rpt

.PHONY: tool-synth
tool-synth:
	@mkdir -p $(BUILD)/synth
	@rm -rf $(addprefix $(BUILD)/synth/,$(SYNTH_REPORTS) brn_top.v stages)
	gatesyn --run-record $(BUILD)/synth/record.json tools/synth.tcl brn_top $(TOP_SYN_LIST) \
	  syn/brn_top.sdc $(BUILD)/synth $(SYNTH_THREADS) 2>&1 | tee $(BUILD)/synth/synth.log
	@for report in brn_top.v $(SYNTH_REPORTS); do \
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

# eqcheck refuses inputs in its working folder and paths through links, so the
# reference, a copy of the netlist and the stages of the run lie one folder below.
# The stages only guide the search. Only exit 0 is a proof: 2 is no answer.
EQUIV_DIR     := $(BUILD)/equiv
EQUIV_LIBS    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                 $(sort $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib))
EQUIV_THREADS ?= 3
EQUIV_BUDGET  ?= 5400

.PHONY: tool-equiv
tool-equiv:
	@test -s $(BUILD)/synth/brn_top.v -a -d $(BUILD)/synth/stages || { echo "error: no netlist or stages in $(BUILD)/synth"; exit 1; }
	@rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)/in
	gatesyn ref --top brn_top $(addprefix --lib ,$(EQUIV_LIBS)) --threads $(EQUIV_THREADS) \
	  --findings $(EQUIV_DIR)/in/findings.txt -o $(EQUIV_DIR)/in/ref.v -f $(TOP_SYN_LIST) 2>&1 | tee $(EQUIV_DIR)/ref.log
	cp $(BUILD)/synth/brn_top.v $(EQUIV_DIR)/in/net.v
	cp -r $(BUILD)/synth/stages $(EQUIV_DIR)/in/stages
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: brn_top"; \
	   echo "verilog_design2_top: brn_top"; \
	   echo "liberty_files:"; \
	   printf "  - '%s'\n" $(EQUIV_LIBS); \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: [clk]"; \
	   echo "hints: ['in/stages']"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eqcheck.log"; \
	   echo "threads: $(EQUIV_THREADS)"; \
	   echo "budget_wall_s: $(EQUIV_BUDGET)"; } > $(EQUIV_DIR)/job.yaml
	@cd $(EQUIV_DIR) && status=0 && eqcheck --config job.yaml > result.txt 2>&1 || status=$$?; \
	tail -n 5 $(EQUIV_DIR)/result.txt; \
	[ "$$status" = 0 ] || { echo "error: equivalence not proved (exit $$status), see $(EQUIV_DIR)"; exit 1; }
	@echo "equiv passed: $(BUILD)/synth/brn_top.v is equal to the RTL"

# ---- Simulator runs ---------------------------------------------------------

# sim-TARGET runs a registered test with poppy in place of Verilator, in a build
# folder of its own. poppy leaves a pvroot folder in every model it builds, which
# shows that the target did not fall back to Verilator.
SIM_VERILATE   := poppy verilate
SIM_BUILD_JOBS ?= 2

sim-%:
	@rm -rf $(BUILD)/sim/$*
	$(MAKE) --no-print-directory $* BUILD=$(BUILD)/sim/$* VERILATOR="$(SIM_VERILATE)" \
	  VERILATE_BUILD="--build -j $(SIM_BUILD_JOBS)"
	@test -n "$$(find $(BUILD)/sim/$* -type d -name pvroot -print -quit)" || \
	  { echo "error: $* built no model with poppy"; exit 1; }

# ---- Triplicated registers -------------------------------------------------

# The count reads the cell names of the netlist, where a copy keeps its RTL name
# (u_x.copy_a_reg[3]) before a '$' suffix and a vote net may take a port's name.
TMR_LIBS := $(NETLIST_LIBS) $(sort $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib))

.PHONY: tool-tmr-count
tool-tmr-count:
	@test -s $(BUILD)/synth/brn_top.v || { echo "error: no netlist in $(BUILD)/synth; run make synth first"; exit 1; }
	python3 tools/tmr_count.py $(BUILD)/synth/brn_top.v $(TMR_DIR)/instances.tsv \
	  $(addprefix --lib ,$(TMR_LIBS)) -o $(BUILD)/synth/tmr.rpt

# ---- Netlist simulation -----------------------------------------------------

# The flip-flop models name their state after the Liberty state (IQ), which the
# upset injection of the netlist test looks for. The clock gate cell gets no model
# from the library and is modelled in dv/top.
NETLIST_VERILATOR := poppy verilate

$(BUILD)/netlist/cells.v: tools/tools.mk
	@mkdir -p $(dir $@)
	gatesyn models --lib $(NETLIST_LIBS) -o $@
