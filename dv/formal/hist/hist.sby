# ============================================================================
# hist.sby : every fate counted exactly once in its half
# ============================================================================

[tasks]
link
counter

[options]
mode prove
link: depth 4
counter: depth 8
timeout 600

[engines]
smtbmc bitwuzla

[script]
link: read_slang --top hist_formal -D LINK_PROOF -I rtl/include brn_tmr_reg.v brn_err_report.v brn_fifo.v brn_log_drop.v clock_gate_cut.sv hist_counter_cut.sv brn_hist_pending.v brn_hist_close.v brn_hist_pipe.v brn_hist.v hist_formal.sv
counter: read_slang --top hist_formal -D COUNTER_PROOF -I rtl/include brn_tmr_reg.v brn_err_report.v brn_fifo.v brn_log_drop.v clock_gate_cut.sv hist_counter_cut.sv brn_hist_pending.v brn_hist_close.v brn_hist_pipe.v brn_hist.v hist_formal.sv
setundef -undriven -anyseq
prep -top hist_formal
flatten
opt_clean

[files]
rtl/include/brn_defs.vh
rtl/lib/brn_tmr_reg.v
rtl/lib/brn_err_report.v
rtl/lib/brn_fifo.v
rtl/lib/brn_log_drop.v
rtl/hist/brn_hist_pending.v
rtl/hist/brn_hist_close.v
rtl/hist/brn_hist_pipe.v
rtl/hist/brn_hist.v
dv/formal/hist/hist_counter_cut.sv
dv/formal/common/clock_gate_cut.sv
dv/formal/hist/hist_formal.sv
