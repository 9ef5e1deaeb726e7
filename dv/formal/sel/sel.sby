# ============================================================================
# sel.sby : rail-off bound of the latch-up supervisor
# ============================================================================

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top sel_formal -I rtl/include brn_tmr_reg.v brn_log_drop.v brn_sel_rail.v brn_sel_steps.v brn_sel_log.v brn_sel.v sel_formal.sv
prep -top sel_formal

[files]
rtl/include/brn_defs.vh
rtl/lib/brn_tmr_reg.v
rtl/lib/brn_log_drop.v
rtl/sel/brn_sel_rail.v
rtl/sel/brn_sel_steps.v
rtl/sel/brn_sel_log.v
rtl/sel/brn_sel.v
dv/formal/sel/sel_formal.sv
