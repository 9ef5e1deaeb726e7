# ============================================================================
# netlist.mk : top-level test of the synthesized netlist
# ============================================================================

# This file is read before test.mk, so the variables of test.mk appear only in
# recipes. The netlist comes from make synth and the cell models from the library.
NETLIST         ?= $(BUILD)/synth/brn_top_flat.v
NETLIST_BUILD   := $(BUILD)/netlist
NETLIST_BINARY  := $(NETLIST_BUILD)/tb_netlist/tb_netlist
NETLIST_CELLS   := $(NETLIST_BUILD)/cells.v
NETLIST_CASES   := netlist_clean netlist_upsets
NETLIST_PERIODS ?= 5
NETLIST_JOBS    ?= 3
NETLIST_TIMEOUT ?= 14400
NETLIST_HARNESS := dv/common/brn_image.cpp dv/common/brn_events.cpp dv/model/brn_model.cpp \
                   dv/model/brn_model_scrub.cpp

# Only the stored state of the flip-flop cells is public, for the upset injection.
# Warnings of the PDK models and the generated netlist do not stop the build, because
# neither is project source.
$(NETLIST_BINARY): dv/top/tb_netlist.cpp dv/top/netlist_icg.v dv/top/netlist_public.vlt dv/top/netlist.mk \
                   $(NETLIST_HARNESS) $(wildcard dv/common/*.h dv/model/*.h dv/top/*.h) $(NETLIST_CELLS)
	@test -s $(NETLIST) || { echo "error: no netlist at $(NETLIST); run make synth first"; exit 1; }
	@mkdir -p $(dir $@)
	$(NETLIST_VERILATOR) $(VERILATOR_TEST_FLAGS) $(TOP_CFLAGS) --vpi -Wno-fatal --build -j $(NETLIST_JOBS) \
	  --top-module brn_top --Mdir $(dir $@) -o tb_netlist $(SRAM_MODELS) \
	  dv/top/netlist_public.vlt $(NETLIST_CELLS) dv/top/netlist_icg.v $(NETLIST) \
	  $(abspath dv/top/tb_netlist.cpp $(NETLIST_HARNESS))

.PHONY: build-test-netlist test-netlist

build-test-netlist: $(NETLIST_BINARY)

# Both cases run the same stimulus; their output traces must be equal tick for tick.
test-netlist: build-test-netlist
	@mkdir -p $(NETLIST_BUILD)/log
	@printf '%s\n' $(NETLIST_CASES) | xargs -P 2 -I{} sh -c \
	  'timeout $(NETLIST_TIMEOUT) $(NETLIST_BINARY) $(TOP_PLUSARGS) +periods=$(NETLIST_PERIODS) \
	     +trace=$(NETLIST_BUILD)/log/{}.trace {} > $(NETLIST_BUILD)/log/{}.log 2>&1; echo $$? > $(NETLIST_BUILD)/log/{}.rc'
	@status=0; \
	for name in $(NETLIST_CASES); do \
	  cat $(NETLIST_BUILD)/log/$$name.log; \
	  grep -q "^PASS $$name$$" $(NETLIST_BUILD)/log/$$name.log && [ "$$(cat $(NETLIST_BUILD)/log/$$name.rc)" = 0 ] || status=1; \
	done; \
	if [ -s $(NETLIST_BUILD)/log/netlist_clean.trace ] && \
	   cmp -s $(NETLIST_BUILD)/log/netlist_clean.trace $(NETLIST_BUILD)/log/netlist_upsets.trace; then \
	  echo "PASS netlist_traces: $$(wc -l < $(NETLIST_BUILD)/log/netlist_clean.trace) trace points equal"; \
	else \
	  echo "FAIL netlist_traces: outputs differ from the run without upsets"; \
	  diff $(NETLIST_BUILD)/log/netlist_clean.trace $(NETLIST_BUILD)/log/netlist_upsets.trace | head -4; \
	  status=1; \
	fi; \
	exit $$status

# The same netlist from unknown state: every control output must be as specified
# in reset and known in every tick after it.
.PHONY: test-netlist-x
test-netlist-x:
	+@$(MAKE) --no-print-directory tool-netlist-x NETLIST=$(NETLIST)
