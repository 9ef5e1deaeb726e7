# ============================================================================
# tag.sby : ingress tags carry the bank, parity and time of the sample tick
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top tag_formal -I rtl/include brn_secded_enc.v brn_secded_dec.v brn_ram_1p.v brn_ram_2p.v brn_ecc_ram_1p.v brn_ecc_ram_2p.v brn_tmr_reg.v brn_err_report.v brn_table_2bank.v brn_log_drop.v brn_ingress_table.v brn_ingress_lane.v brn_ingress.v tag_formal.sv
prep -top tag_formal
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
rtl/lib/brn_tmr_reg.v
rtl/lib/brn_err_report.v
rtl/lib/brn_table_2bank.v
rtl/lib/brn_log_drop.v
rtl/ingress/brn_ingress_table.v
rtl/ingress/brn_ingress_lane.v
rtl/ingress/brn_ingress.v
dv/formal/tag/tag_formal.sv
