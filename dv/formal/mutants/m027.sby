# ============================================================================
# m027.sby : M027 mutant equivalence of the shaper lane
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top m027_formal -I rtl/include brn_secded_enc.v brn_secded_dec.v brn_ram_1p.v brn_ram_2p.v brn_ecc_ram_1p.v brn_ecc_ram_2p.v brn_fifo.v brn_tmr_reg.v brn_err_report.v brn_table_2bank.v brn_shaper_table.v brn_shaper_shadow.v brn_shaper_delay.v brn_shaper_residue.v brn_shaper_filter.v brn_shaper_capture.v brn_shaper_norm.v brn_shaper_lane_mutant.v m027_formal.sv
prep -top m027_formal
flatten
opt_clean

[files]
rtl/include/brn_defs.vh
rtl/include/brn_secded.vh
rtl/lib/brn_secded_enc.v
rtl/lib/brn_secded_dec.v
rtl/lib/brn_ram_1p.v
rtl/lib/brn_ram_2p.v
rtl/lib/brn_ecc_ram_1p.v
rtl/lib/brn_ecc_ram_2p.v
rtl/lib/brn_fifo.v
rtl/lib/brn_tmr_reg.v
rtl/lib/brn_err_report.v
rtl/lib/brn_table_2bank.v
rtl/shaper/brn_shaper_table.v
rtl/shaper/brn_shaper_shadow.v
rtl/shaper/brn_shaper_delay.v
rtl/shaper/brn_shaper_residue.v
rtl/shaper/brn_shaper_filter.v
rtl/shaper/brn_shaper_capture.v
rtl/shaper/brn_shaper_norm.v
mutant/brn_shaper_lane_mutant.v
dv/formal/mutants/m027_formal.sv
