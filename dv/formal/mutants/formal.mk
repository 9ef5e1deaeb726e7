# ============================================================================
# formal.mk : equivalence proofs of the mutants recorded as equivalent
# ============================================================================

MUTANT_PROOFS     := M023 M027 M030
MUTANT_FORMAL_DIR := $(or $(BUILD),build)/mutants/formal

# formal-mutant-ID writes the row's mutated module from the table into the build
# folder, points the [files] entries under mutant/ at it and runs the proof. The
# runner refuses a row whose old text has moved, so a stale row fails here too.
.PHONY: formal-mutants $(addprefix formal-mutant-,$(MUTANT_PROOFS))
$(addprefix formal-mutant-,$(MUTANT_PROOFS)): formal-mutant-%: dv/mutants/mutants.tsv
	@mkdir -p $(MUTANT_FORMAL_DIR)/$*
	python3 dv/mutants/run.py --write-mutant $* --out $(MUTANT_FORMAL_DIR)/$*/mutant
	sed 's@^mutant/@$(MUTANT_FORMAL_DIR)/$*/mutant/@' dv/formal/mutants/$(shell echo $* | tr A-Z a-z).sby \
	  > $(MUTANT_FORMAL_DIR)/$*/proof.sby
	TMPDIR=/tmp timeout 900 sby -f -d $(MUTANT_FORMAL_DIR)/$*/proof $(MUTANT_FORMAL_DIR)/$*/proof.sby \
	  > $(MUTANT_FORMAL_DIR)/$*/proof.log 2>&1 || { tail -20 $(MUTANT_FORMAL_DIR)/$*/proof.log; exit 1; }
	@grep -q 'DONE (PASS' $(MUTANT_FORMAL_DIR)/$*/proof.log || { tail -20 $(MUTANT_FORMAL_DIR)/$*/proof.log; exit 1; }
	@grep 'successful proof\|DONE' $(MUTANT_FORMAL_DIR)/$*/proof.log

formal-mutants: $(addprefix formal-mutant-,$(MUTANT_PROOFS))

FORMAL_TARGETS += formal-mutants
