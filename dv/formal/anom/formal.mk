# ============================================================================
# formal.mk : anomaly link, every start ends once and in pass order
# ============================================================================

ANOM_FORMAL_DIR   := $(or $(BUILD),build)/anom/formal
ANOM_FORMAL_FILES := dv/formal/anom/anom.sby dv/formal/anom/anom_formal.sv dv/formal/anom/anom_mem_cut.sv \
                     dv/formal/common/clock_gate_cut.sv rtl/include/brn_defs.vh $(wildcard rtl/anom/*.v) \
                     rtl/bnn/brn_bnn_seq.v rtl/lib/brn_tmr_reg.v rtl/lib/brn_err_report.v

# Both tasks must end in PASS: the proof, and the cover run that shows a cancel
# removing a held result. Each gives up after the time-out in anom.sby.
.PHONY: formal-anom
formal-anom: $(ANOM_FORMAL_FILES)
	@mkdir -p $(ANOM_FORMAL_DIR)
	TMPDIR=/tmp timeout 900 sby -f --prefix $(ANOM_FORMAL_DIR)/anom dv/formal/anom/anom.sby \
	  > $(ANOM_FORMAL_DIR)/anom.log 2>&1 || { tail -20 $(ANOM_FORMAL_DIR)/anom.log; exit 1; }
	@test "$$(grep -c 'DONE (PASS' $(ANOM_FORMAL_DIR)/anom.log)" = 2 || { tail -20 $(ANOM_FORMAL_DIR)/anom.log; exit 1; }
	@grep 'successful proof\|Reached cover\|DONE' $(ANOM_FORMAL_DIR)/anom.log

FORMAL_TARGETS += formal-anom
