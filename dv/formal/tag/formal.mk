# ============================================================================
# formal.mk : ingress tag rule
# ============================================================================

TAG_FORMAL_DIR   := $(or $(BUILD),build)/tag/formal
TAG_FORMAL_FILES := dv/formal/tag/tag.sby dv/formal/tag/tag_formal.sv rtl/include/brn_defs.vh \
                    $(wildcard rtl/ingress/*.v) $(wildcard rtl/lib/*.v)

# Both tasks must end in PASS: the proof, and the cover run that shows a sample
# leaving with a period tag no longer in force.
.PHONY: formal-tag
formal-tag: $(TAG_FORMAL_FILES)
	@mkdir -p $(TAG_FORMAL_DIR)
	TMPDIR=/tmp timeout 900 sby -f --prefix $(TAG_FORMAL_DIR)/tag dv/formal/tag/tag.sby \
	  > $(TAG_FORMAL_DIR)/tag.log 2>&1 || { tail -20 $(TAG_FORMAL_DIR)/tag.log; exit 1; }
	@test "$$(grep -c 'DONE (PASS' $(TAG_FORMAL_DIR)/tag.log)" = 2 || { tail -20 $(TAG_FORMAL_DIR)/tag.log; exit 1; }
	@grep 'successful proof\|Reached cover\|DONE' $(TAG_FORMAL_DIR)/tag.log

FORMAL_TARGETS += formal-tag
