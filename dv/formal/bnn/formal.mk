# ============================================================================
# formal.mk : every classifier arrival ends in exactly one fate
# ============================================================================

BNN_FORMAL_DIR   := $(or $(BUILD),build)/bnn/formal
BNN_FORMAL_FILES := dv/formal/bnn/bnn.sby dv/formal/bnn/bnn_formal.sv dv/formal/bnn/bnn_netmem_cut.sv \
                    dv/formal/common/clock_gate_cut.sv rtl/include/brn_defs.vh $(wildcard rtl/bnn/*.v) $(wildcard rtl/lib/*.v)

# Both tasks must end in PASS: the proof, and the cover run that shows an arrival
# while two events wait. Each gives up after the time-out in bnn.sby.
.PHONY: formal-bnn
formal-bnn: $(BNN_FORMAL_FILES)
	@mkdir -p $(BNN_FORMAL_DIR)
	TMPDIR=/tmp timeout 900 sby -f --prefix $(BNN_FORMAL_DIR)/bnn dv/formal/bnn/bnn.sby \
	  > $(BNN_FORMAL_DIR)/bnn.log 2>&1 || { tail -20 $(BNN_FORMAL_DIR)/bnn.log; exit 1; }
	@test "$$(grep -c 'DONE (PASS' $(BNN_FORMAL_DIR)/bnn.log)" = 2 || { tail -20 $(BNN_FORMAL_DIR)/bnn.log; exit 1; }
	@grep 'successful proof\|Reached cover\|DONE' $(BNN_FORMAL_DIR)/bnn.log

FORMAL_TARGETS += formal-bnn
