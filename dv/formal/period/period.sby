# ============================================================================
# period.sby : no period mixes images
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top period_formal -I rtl/include brn_tmr_reg.v brn_sys_period.v brn_cfg_banks.v period_formal.sv
prep -top period_formal

[files]
rtl/include/brn_defs.vh
rtl/lib/brn_tmr_reg.v
rtl/sys/brn_sys_period.v
rtl/cfg/brn_cfg_banks.v
dv/formal/period/period_formal.sv
