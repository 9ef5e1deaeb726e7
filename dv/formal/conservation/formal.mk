# ============================================================================
# formal.mk : triggers retired exactly once at two channels
# ============================================================================

CONSERVATION_FORMAL_DIR   := $(or $(BUILD),build)/conservation/formal
CONSERVATION_FORMAL_FILES := dv/formal/conservation/conservation.sby \
                             dv/formal/conservation/conservation_formal.sv rtl/include/brn_defs.vh \
                             $(wildcard rtl/coinc/*.v) $(wildcard rtl/lib/*.v)

# The engine gives up after the time-out in the .sby file, which leaves the proof
# undecided and fails the target.
.PHONY: formal-conservation
formal-conservation: $(CONSERVATION_FORMAL_FILES)
	@mkdir -p $(CONSERVATION_FORMAL_DIR)
	TMPDIR=/tmp timeout 600 sby -f -d $(CONSERVATION_FORMAL_DIR)/conservation dv/formal/conservation/conservation.sby \
	  > $(CONSERVATION_FORMAL_DIR)/conservation.log 2>&1 || { tail -20 $(CONSERVATION_FORMAL_DIR)/conservation.log; exit 1; }
	@grep -q 'DONE (PASS' $(CONSERVATION_FORMAL_DIR)/conservation.log || \
	  { tail -20 $(CONSERVATION_FORMAL_DIR)/conservation.log; exit 1; }
	@grep 'successful proof\|DONE' $(CONSERVATION_FORMAL_DIR)/conservation.log

FORMAL_TARGETS += formal-conservation
