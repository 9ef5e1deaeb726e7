# ============================================================================
# m023.sby : M023 mutant equivalence of the ingress hold word
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top m023_formal -I rtl/include brn_secded_enc.v brn_secded_dec.v brn_ram_1p.v brn_ram_2p.v brn_ecc_ram_1p.v brn_ecc_ram_2p.v brn_fifo.v brn_tmr_reg.v brn_err_report.v brn_log_drop.v brn_table_2bank.v brn_ingress_table.v brn_ingress_lane.v brn_ingress_mutant.v m023_formal.sv
prep -top m023_formal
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
rtl/lib/brn_log_drop.v
rtl/lib/brn_table_2bank.v
rtl/ingress/brn_ingress_table.v
rtl/ingress/brn_ingress_lane.v
mutant/brn_ingress_mutant.v
dv/formal/mutants/m023_formal.sv
