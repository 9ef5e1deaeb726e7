# ============================================================================
# conservation.sby : triggers retired exactly once at two channels
# ============================================================================

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --top conservation_formal brn_secded_enc.v brn_secded_dec.v brn_ram_1p.v brn_ram_2p.v brn_ecc_ram_1p.v brn_ecc_ram_2p.v brn_fifo.v brn_tmr_reg.v brn_err_report.v brn_log_drop.v brn_table_2bank.v brn_coinc_tables.v brn_coinc_match.v brn_coinc_oldest.v brn_coinc_alloc.v brn_coinc_tracker.v brn_coinc_slot.v brn_coinc_result.v brn_coinc_close.v brn_coinc_out.v brn_coinc.v conservation_formal.sv
prep -top conservation_formal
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
rtl/coinc/brn_coinc_tables.v
rtl/coinc/brn_coinc_match.v
rtl/coinc/brn_coinc_oldest.v
rtl/coinc/brn_coinc_alloc.v
rtl/coinc/brn_coinc_tracker.v
rtl/coinc/brn_coinc_slot.v
rtl/coinc/brn_coinc_result.v
rtl/coinc/brn_coinc_close.v
rtl/coinc/brn_coinc_out.v
rtl/coinc/brn_coinc.v
dv/formal/conservation/conservation_formal.sv
