# ============================================================================
# m030.sby : M030 mutant equivalence of the rail
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top m030_formal -I rtl/include brn_tmr_reg.v brn_sel_rail.v brn_sel_rail_mutant.v m030_formal.sv
prep -top m030_formal

[files]
rtl/include/brn_defs.vh
rtl/lib/brn_tmr_reg.v
rtl/sel/brn_sel_rail.v
mutant/brn_sel_rail_mutant.v
dv/formal/mutants/m030_formal.sv
