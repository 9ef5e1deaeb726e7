# ============================================================================
# model.mk : brn_top models shared by the top-level testbenches
# ============================================================================

# Fragments that sort before this one include it themselves, so it is guarded against
# a second reading.
ifndef TOP_MODEL_MK
TOP_MODEL_MK := 1

# The -MAKEFLAGS of TOP_CFLAGS reach only a --build, so the model's own make takes the
# optimisation levels from TOP_MODEL_OPT. The model code at -O1 ran the cases faster
# than at -O2 or -O3 and compiles in about 60 % of the time. The runtime library is
# compiled with -O3, which unrolls the assertion-control query that every cover point
# makes in every evaluation.
TOP_MODEL_ROOT    := $(BUILD)/top/model
TOP_MODEL_JOBS    ?= 3
TOP_MODEL_OPT     := OPT_FAST=-O1 OPT_GLOBAL=-O3
TOP_MODEL_HARNESS := $(sort $(wildcard dv/common/brn_*.cpp dv/model/brn_*.cpp))
TOP_MODEL_INPUTS  := $(TOP_MODEL_HARNESS) dv/top/model.mk dv/top/public.vlt scripts/link_model.mk \
                     $(wildcard $(RTL_ROOT)/*/*.v $(RTL_ROOT)/*/*.sv $(RTL_ROOT)/include/*.vh \
                                $(RTL_ROOT)/*.f $(RTL_ROOT)/*/*.f)
TOP_MODEL_DEPENDS := $(TOP_MODEL_INPUTS) $(wildcard dv/common/*.h dv/model/*.h dv/top/*.h)

# ---- Flavours ---------------------------------------------------------------

# One model per set of public-access flags. The public model makes public only the
# signals of dv/top/public.vlt.
TOP_MODEL_FLAGS_plain  =
TOP_MODEL_FLAGS_public = $(TOP_PUBLIC)

# The plain model is verilated without --vpi, so its folder also compiles the VPI
# runtime for the testbenches that include the probe. On this model every lookup by
# name finds nothing.
TOP_MODEL_OBJECTS_plain  = verilated_vpi.o
TOP_MODEL_OBJECTS_public =

# ---- Model ------------------------------------------------------------------

$(TOP_MODEL_ROOT)/%/built: $(TOP_MODEL_INPUTS)
	@mkdir -p $(dir $@)
	@rm -rf $@
	$(TOP_VERILATOR) $(VERILATOR_TEST_FLAGS) $(TOP_CFLAGS) $(TOP_MODEL_FLAGS_$*) \
	  --top-module brn_top --Mdir $(dir $@) -o brn_top_model \
	  +incdir+$(RTL_ROOT)/include -f $(TOP_LIST) -f $(CHECKER_LIST) $(abspath $(TOP_MODEL_HARNESS))
	@touch $@

# The stamp is reached through a pattern rule, so make would delete it as intermediate.
.PRECIOUS: $(TOP_MODEL_ROOT)/%/built

# Every harness source is compiled with the model, so each testbench compiles only
# its own file and links the harness objects it names. Their header dependencies are
# kept by the generated makefile.
top-model-%: $(TOP_MODEL_ROOT)/%/built
	+@$(MAKE) -s --no-print-directory -C $(TOP_MODEL_ROOT)/$* -f $(CURDIR)/scripts/link_model.mk \
	  -j $(TOP_MODEL_JOBS) $(TOP_MODEL_OPT) objects $(TOP_MODEL_OBJECTS_$*)

# ---- Signal names -----------------------------------------------------------

# names.txt lists every signal of the design, public or not, for the upset injection.
# It comes from the headers of a model that is verilated with every signal public
# and never compiled. Names that Verilator makes up (__V*, _Vpast*, clk__0) are left out.
# The list does not depend on the flavour, so it is made once, and only when a
# testbench that reads it is built.
TOP_NAMES := $(TOP_MODEL_ROOT)/names.txt

$(TOP_NAMES): $(TOP_MODEL_INPUTS)
	@mkdir -p $(dir $@)
	@rm -rf $@ $(TOP_MODEL_ROOT)/names
	$(VERILATOR_BASE) --cc --quiet --assert --public-flat-rw --top-module brn_top --Mdir $(TOP_MODEL_ROOT)/names \
	  +incdir+$(RTL_ROOT)/include -f $(TOP_LIST) -f $(CHECKER_LIST)
	@grep -oh 'brn_top__DOT__[A-Za-z0-9_]*' $(TOP_MODEL_ROOT)/names/Vbrn_top*.h | sort -u | \
	  sed -e 's/__DOT__/./g' -e 's/__BRA__/[/g' -e 's/__KET__/]/g' | \
	  grep -v -e '__V' -e '\._V' -e '__[0-9][0-9]*$$' > $@.tmp
	@rm -rf $(TOP_MODEL_ROOT)/names
	@mv $@.tmp $@

.PHONY: top-model-names
top-model-names: $(TOP_NAMES)

# ---- Testbenches ------------------------------------------------------------

# $(call top_binary,NAME,FLAVOUR,HARNESS,NAMES,SOURCE) links $(TOP_BUILD)/NAME/NAME
# from dv/top/SOURCE.cpp (SOURCE defaults to NAME) and the HARNESS sources against the
# FLAVOUR model, and puts names.txt beside it when NAMES is given. The test targets run
# as separate make processes, so the model and the names are built under a lock and
# the second process to take it finds them done.
define top_binary
$(BUILD)/top/$(1)/$(1): dv/top/$(or $(5),$(1)).cpp $(TOP_MODEL_DEPENDS)
	@mkdir -p $$(dir $$@) $(TOP_MODEL_ROOT)
	@rm -f $$(dir $$@)names.txt
	+flock $(TOP_MODEL_ROOT)/$(2).lock $$(MAKE) --no-print-directory top-model-$(2)
	+$$(MAKE) -s --no-print-directory -C $(TOP_MODEL_ROOT)/$(2) -f $(CURDIR)/scripts/link_model.mk $(TOP_MODEL_OPT) \
	  NAME=$(1) SOURCE=$(abspath dv/top/$(or $(5),$(1)).cpp) HARNESS="$(notdir $(basename $(3)))" \
	  OUTPUT=$$(abspath $$@) $$(abspath $$@)
	$(if $(4),+flock $(TOP_MODEL_ROOT)/names.lock $$(MAKE) --no-print-directory top-model-names)
	$(if $(4),@cp $(TOP_NAMES) $$(dir $$@)names.txt)
endef

# ---- Cases on both models ----------------------------------------------------

# A testbench that links both models lists the cases that reach a design signal by
# name in TARGET-public.txt and the rest in TARGET.txt. The target runs the second
# list on the plain model as TARGET-plain and then the first on the public model, and
# the log of TARGET holds both in that order. $(call top_public_cases,TARGET) reads
# the public list and stops make if a case is in both.
top_public_cases = $(strip $(call read_cases,$(1)-public) \
                   $(if $(filter $(call read_cases,$(1)),$(call read_cases,$(1)-public)), \
                        $(error $(1)-public.txt repeats cases of $(1).txt)))

# $(call top_run_plain,TARGET) runs TARGET-plain in a make of its own, before the
# public cases. top_run prints its log and ends the recipe when a case failed, so the
# output and status of this make are dropped, and its log and status lead those of
# TARGET through FIRST_LOG. A run that wrote no status fails as a whole.
define top_run_plain
	@rm -f $(BUILD)/test/$(1)-plain.log $(BUILD)/test/$(1)-plain.rc
	@$(MAKE) --no-print-directory $(1)-plain TEST_TIMEOUT=$(TEST_TIMEOUT) > /dev/null 2>&1 || true
	@test -f $(BUILD)/test/$(1)-plain.rc || \
	  { mkdir -p $(BUILD)/test; echo "FAIL $(1)-plain: the cases on the plain model wrote no result" \
	      > $(BUILD)/test/$(1)-plain.log; echo 1 > $(BUILD)/test/$(1)-plain.rc; }
endef

endif
