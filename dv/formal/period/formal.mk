# ============================================================================
# formal.mk : proof that no period mixes images
# ============================================================================

PERIOD_FORMAL_DIR   := $(or $(BUILD),build)/period/formal
PERIOD_FORMAL_FILES := dv/formal/period/period.sby dv/formal/period/period_formal.sv rtl/include/brn_defs.vh \
                       rtl/lib/brn_tmr_reg.v rtl/sys/brn_sys_period.v rtl/cfg/brn_cfg_banks.v

# Both tasks must end in PASS: the proof, and the cover run that shows the
# assumptions still let an event outlive a swap while a stage waits.
.PHONY: formal-period
formal-period: $(PERIOD_FORMAL_FILES)
	@mkdir -p $(PERIOD_FORMAL_DIR)
	TMPDIR=/tmp timeout 600 sby -f --prefix $(PERIOD_FORMAL_DIR)/period dv/formal/period/period.sby \
	  > $(PERIOD_FORMAL_DIR)/period.log 2>&1 || { tail -20 $(PERIOD_FORMAL_DIR)/period.log; exit 1; }
	@test "$$(grep -c 'DONE (PASS' $(PERIOD_FORMAL_DIR)/period.log)" = 2 || { tail -20 $(PERIOD_FORMAL_DIR)/period.log; exit 1; }
	@grep 'successful proof\|Reached cover\|DONE' $(PERIOD_FORMAL_DIR)/period.log

FORMAL_TARGETS += formal-period
