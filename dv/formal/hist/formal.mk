# ============================================================================
# formal.mk : every fate counted exactly once in its half
# ============================================================================

HIST_FORMAL_DIR   := $(or $(BUILD),build)/hist/formal
HIST_FORMAL_FILES := dv/formal/hist/hist.sby dv/formal/hist/hist_formal.sv dv/formal/hist/hist_counter_cut.sv \
                     dv/formal/common/clock_gate_cut.sv rtl/include/brn_defs.vh $(wildcard rtl/hist/*.v) \
                     rtl/lib/brn_tmr_reg.v rtl/lib/brn_err_report.v rtl/lib/brn_fifo.v

# Both tasks must end in PASS: the link proof and the counter proof. Each gives
# up after the time-out in hist.sby.
.PHONY: formal-hist
formal-hist: $(HIST_FORMAL_FILES)
	@mkdir -p $(HIST_FORMAL_DIR)
	TMPDIR=/tmp timeout 900 sby -f --prefix $(HIST_FORMAL_DIR)/hist dv/formal/hist/hist.sby \
	  > $(HIST_FORMAL_DIR)/hist.log 2>&1 || { tail -20 $(HIST_FORMAL_DIR)/hist.log; exit 1; }
	@test "$$(grep -c 'DONE (PASS' $(HIST_FORMAL_DIR)/hist.log)" = 2 || { tail -20 $(HIST_FORMAL_DIR)/hist.log; exit 1; }
	@grep 'successful proof\|DONE' $(HIST_FORMAL_DIR)/hist.log

FORMAL_TARGETS += formal-hist
