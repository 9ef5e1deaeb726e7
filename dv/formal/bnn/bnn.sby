# ============================================================================
# bnn.sby : every classifier arrival ends in exactly one fate
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 21
timeout 600

[engines]
smtbmc yices

[script]
prove: read_slang --top bnn_formal -I rtl/include brn_secded_enc.v brn_secded_dec.v brn_ram_1p.v brn_ram_2p.v brn_ecc_ram_1p.v brn_ecc_ram_2p.v brn_fifo.v brn_tmr_reg.v brn_err_report.v brn_log_drop.v brn_table_2bank.v clock_gate_cut.sv bnn_netmem_cut.sv brn_bnn_queue.v brn_bnn_tables.v brn_bnn_datapath.v brn_bnn_argmax.v brn_bnn_seq.v brn_bnn_reload.v brn_bnn_result.v brn_bnn_log.v brn_bnn.v bnn_formal.sv
cover: read_slang --top bnn_formal -D COVER_RUN -I rtl/include brn_secded_enc.v brn_secded_dec.v brn_ram_1p.v brn_ram_2p.v brn_ecc_ram_1p.v brn_ecc_ram_2p.v brn_fifo.v brn_tmr_reg.v brn_err_report.v brn_log_drop.v brn_table_2bank.v clock_gate_cut.sv bnn_netmem_cut.sv brn_bnn_queue.v brn_bnn_tables.v brn_bnn_datapath.v brn_bnn_argmax.v brn_bnn_seq.v brn_bnn_reload.v brn_bnn_result.v brn_bnn_log.v brn_bnn.v bnn_formal.sv
setundef -undriven -anyseq
prep -top bnn_formal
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
rtl/bnn/brn_bnn_queue.v
rtl/bnn/brn_bnn_tables.v
rtl/bnn/brn_bnn_datapath.v
rtl/bnn/brn_bnn_argmax.v
rtl/bnn/brn_bnn_seq.v
rtl/bnn/brn_bnn_reload.v
rtl/bnn/brn_bnn_result.v
rtl/bnn/brn_bnn_log.v
rtl/bnn/brn_bnn.v
dv/formal/bnn/bnn_netmem_cut.sv
dv/formal/common/clock_gate_cut.sv
dv/formal/bnn/bnn_formal.sv
