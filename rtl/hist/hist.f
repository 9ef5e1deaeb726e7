rtl/hist/brn_hist_pending.v
rtl/hist/brn_hist_pipe.v
rtl/hist/brn_hist_close.v
rtl/hist/brn_hist.v
