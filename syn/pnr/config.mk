# ============================================================================
# config.mk : layout of one unit in the OpenROAD flow
# ============================================================================

# The Makefile gives UNIT (brn_shaper, say), UNIT_NETLIST, the unit's module
# from the synthesized netlist, and WORK_HOME, its build folder.
PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM        = ihp-sg13g2

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES       = $(UNIT_NETLIST)
export SDC_FILE            = $(PNR_DIR)brn_unit.sdc

# ---- Corners ----------------------------------------------------------------

export CORNERS = slow fast

# ---- SRAM macros ------------------------------------------------------------

SRAM_ROOT   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
UNIT_MACROS := $(sort $(shell grep -o 'RM_IHPSG13_[0-9A-Za-z_]*' $(UNIT_NETLIST)))

export ADDITIONAL_LEFS      = $(foreach macro,$(UNIT_MACROS),$(SRAM_ROOT)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(UNIT_MACROS),$(SRAM_ROOT)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(UNIT_MACROS),$(SRAM_ROOT)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(UNIT_MACROS),$(SRAM_ROOT)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(UNIT_MACROS),$(SRAM_ROOT)/lib/$(macro)_fast_1p32V_m55C.lib)

# The PDK gives the SRAM fast corner at -55 C only, beside the cells' -40 C.

# The classifier's floorplan at 10 um left a 15.6 um channel between two macro
# rows that the grid could not repair, so its macros keep 20 um apart.
export MACRO_PLACE_HALO = $(if $(filter brn_bnn,$(UNIT)),20 20,10 10)
export PDN_TCL          = $(PNR_DIR)pdn.tcl

# ---- Floorplan and placement ------------------------------------------------

# Units with macros need room around them for the pins and the halo.
# The classifier's clock tree, which starts at its own clock gate, reached the
# registers about 3.4 ns late at the slow corner in a core filled to 35 %, and its
# hold repair ran out of room, so its core is filled to 50 % like the units without
# macros.
export CORE_UTILIZATION ?= $(if $(filter brn_bnn,$(UNIT)),50,$(if $(UNIT_MACROS),35,50))
export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT   = 100

# ---- Timing -----------------------------------------------------------------

# The classifier's repair at 0.2 ns once left a register-to-macro path 0.015 ns
# short of hold at the fast corner, and at 0.3 ns its delay cells on the queue's
# write path cost slow setup, so its repair aims at 0.25 ns. A margin is a target of
# the repair, and no constraint changes with it.
export HOLD_SLACK_MARGIN = $(if $(filter brn_bnn,$(UNIT)),0.25,0.2)

# The shaper's hold repair after global routing padded the scrub ready at its
# output, where the short path from the request meets the long one from the table
# address, and that path then missed slow setup by 0.15 ns once routed. Its
# repairs keep 0.3 ns of setup slack in hand, so less delay goes there. The
# classifier's hold repair put 0.5 ns of delay cells on the reset input of its queue
# memory, which then missed slow setup by 0.2 ns, so it keeps the same margin.
# The configuration engine's page-buffer writes from its link inputs once ended
# 0.001 ns short of slow setup after the fast hold repair padded them, and the
# histogram unit's hold repair left one path 0.016 ns short of slow setup, so both
# keep the margin. So do the feature and telemetry units, whose inputs from other
# units reach registers behind the clock tree of their own gate, which the hold
# repair pads for.
export SETUP_SLACK_MARGIN = $(if $(filter brn_shaper brn_bnn brn_cfg brn_hist brn_feat brn_tlm,$(UNIT)),0.3,0)

# Data pins alone are timed until the placement repair has buffered the reset.
export PRE_FLOORPLAN_TCL                = $(PNR_DIR)reset_untimed.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_DIR)reset_timed.tcl
export PRE_CTS_TCL                      = $(PNR_DIR)reset_timed.tcl

# ---- Finish -----------------------------------------------------------------

export USE_FILL = 1

# Slack at each corner, cells, area and unrouted nets for the unit table.
export POST_FINAL_REPORT_TCL = $(PNR_DIR)unit_report.tcl
