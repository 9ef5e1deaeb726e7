// ============================================================================
// sel.f : latch-up supervisor
// ============================================================================
rtl/sel/brn_sel_rail.v
rtl/sel/brn_sel_steps.v
rtl/sel/brn_sel_log.v
rtl/sel/brn_sel.v
