# ============================================================================
# anom.sby : anomaly link, every start ends once and in pass order
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 14
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top anom_formal -I rtl/include brn_tmr_reg.v brn_err_report.v clock_gate_cut.sv anom_mem_cut.sv brn_anom_rows.v brn_anom_seq.v brn_anom_count.v brn_anom_datapath.v brn_anom_results.v brn_anom.v brn_bnn_seq.v anom_formal.sv
setundef -undriven -anyseq
prep -top anom_formal
flatten
opt_clean

[files]
rtl/include/brn_defs.vh
rtl/lib/brn_tmr_reg.v
rtl/lib/brn_err_report.v
rtl/anom/brn_anom_rows.v
rtl/anom/brn_anom_seq.v
rtl/anom/brn_anom_count.v
rtl/anom/brn_anom_datapath.v
rtl/anom/brn_anom_results.v
rtl/anom/brn_anom.v
rtl/bnn/brn_bnn_seq.v
dv/formal/anom/anom_mem_cut.sv
dv/formal/common/clock_gate_cut.sv
dv/formal/anom/anom_formal.sv
