# ============================================================================
# feat.sby : every event leaves the feature unit exactly once
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 80
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top feat_formal brn_secded_enc.v brn_secded_dec.v brn_ram_1p.v brn_ram_2p.v brn_ecc_ram_1p.v brn_ecc_ram_2p.v brn_tmr_reg.v brn_err_report.v brn_table_2bank.v clock_gate_cut.sv brn_feat_thermo_lane.v brn_feat_thermo.v brn_feat.v feat_formal.sv
prep -top feat_formal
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
rtl/feat/brn_feat_thermo_lane.v
rtl/feat/brn_feat_thermo.v
rtl/feat/brn_feat.v
dv/formal/common/clock_gate_cut.sv
dv/formal/feat/feat_formal.sv
