# ============================================================================
# formal.mk : rail-off bound proof of the latch-up supervisor
# ============================================================================

SEL_FORMAL_DIR   := $(or $(BUILD),build)/sel/formal
SEL_FORMAL_FILES := dv/formal/sel/sel.sby dv/formal/sel/sel_formal.sv rtl/include/brn_defs.vh \
                    rtl/lib/brn_tmr_reg.v $(wildcard rtl/sel/*.v)

# sby names the RTL by the paths in sel.sby, so the proof reads rtl/ itself.
# An undecided or failed proof leaves a non-zero status.
.PHONY: formal-sel
formal-sel: $(SEL_FORMAL_FILES)
	@mkdir -p $(SEL_FORMAL_DIR)
	TMPDIR=/tmp sby -f -d $(SEL_FORMAL_DIR)/sel dv/formal/sel/sel.sby > $(SEL_FORMAL_DIR)/sel.log 2>&1 || \
	  { tail -20 $(SEL_FORMAL_DIR)/sel.log; exit 1; }
	@grep -q 'DONE (PASS' $(SEL_FORMAL_DIR)/sel.log || { tail -20 $(SEL_FORMAL_DIR)/sel.log; exit 1; }
	@grep 'successful proof\|DONE' $(SEL_FORMAL_DIR)/sel.log

FORMAL_TARGETS += formal-sel

# The identity that the baseline step of brn_sel_rail is written in
.PHONY: formal-baseline-step
formal-baseline-step: dv/formal/sel/baseline_step.smt2
	@mkdir -p $(SEL_FORMAL_DIR)
	z3 dv/formal/sel/baseline_step.smt2 > $(SEL_FORMAL_DIR)/baseline_step.log 2>&1 || true
	@test "$$(cat $(SEL_FORMAL_DIR)/baseline_step.log)" = unsat || \
	  { echo "error: baseline step identity not proved: $$(cat $(SEL_FORMAL_DIR)/baseline_step.log)"; exit 1; }
	@echo "baseline step identity proved (unsat)"

FORMAL_TARGETS += formal-baseline-step
