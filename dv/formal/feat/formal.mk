# ============================================================================
# formal.mk : every event leaves the feature unit exactly once
# ============================================================================

FEAT_FORMAL_DIR   := $(or $(BUILD),build)/feat/formal
FEAT_FORMAL_FILES := dv/formal/feat/feat.sby dv/formal/feat/feat_formal.sv dv/formal/common/clock_gate_cut.sv \
                     rtl/include/brn_defs.vh $(wildcard rtl/feat/*.v) $(wildcard rtl/lib/*.v)

# Both tasks must end in PASS: the proof, and the cover run that shows an event
# leaving while another waits. Each task gives up after the time-out in feat.sby.
.PHONY: formal-feat
formal-feat: $(FEAT_FORMAL_FILES)
	@mkdir -p $(FEAT_FORMAL_DIR)
	TMPDIR=/tmp timeout 900 sby -f --prefix $(FEAT_FORMAL_DIR)/feat dv/formal/feat/feat.sby \
	  > $(FEAT_FORMAL_DIR)/feat.log 2>&1 || { tail -20 $(FEAT_FORMAL_DIR)/feat.log; exit 1; }
	@test "$$(grep -c 'DONE (PASS' $(FEAT_FORMAL_DIR)/feat.log)" = 2 || { tail -20 $(FEAT_FORMAL_DIR)/feat.log; exit 1; }
	@grep 'successful proof\|Reached cover\|DONE' $(FEAT_FORMAL_DIR)/feat.log

FORMAL_TARGETS += formal-feat
