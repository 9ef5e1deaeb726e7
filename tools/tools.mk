# ============================================================================
# tools.mk : gatesyn and poppy steps of the Makefile
# ============================================================================

SRAM_MODEL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
CELL_MODEL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
SRAM_MODEL_ALL := $(wildcard $(SRAM_MODEL_DIR)/RM_IHPSG13_*.v)
SRAM_MACROS    := $(basename $(notdir $(filter-out %behavioral.v %behavioral_bm_bist.v %_ideal.v,$(SRAM_MODEL_ALL))))
SYNTH_THREADS  ?= $(shell nproc)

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
	@rm -f $(addprefix $(BUILD)/synth/,$(SYNTH_REPORTS) brn_top.v)
	gatesyn --run-record $(BUILD)/synth/record.json tools/synth.tcl brn_top $(TOP_SYN_LIST) \
	  syn/brn_top.sdc $(BUILD)/synth $(SYNTH_THREADS) 2>&1 | tee $(BUILD)/synth/synth.log
	@for report in brn_top.v $(SYNTH_REPORTS); do \
	  test -s $(BUILD)/synth/$$report || { echo "error: $(BUILD)/synth/$$report is missing or empty"; exit 1; }; \
	done
	@grep -Eq '^self-check (proved|simulated)' $(BUILD)/synth/self_check.rpt || { echo "error: self-check open or missing"; exit 1; }
	@! grep -q 'FLOW-042' $(BUILD)/synth/synth.log || { echo "error: the clock is out of reach"; exit 1; }
	@slack=$$(awk '/^worst slack/ { print $$3 }' $(BUILD)/synth/results.rpt); \
	awk -v slack="$$slack" 'BEGIN { exit !(slack ~ /^-?[0-9.]+$$/ && slack >= 0) }' || \
	  { echo "error: worst slack '$$slack' ns"; exit 1; }; \
	echo "synth passed: worst slack $$slack ns, reports in $(BUILD)/synth"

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
