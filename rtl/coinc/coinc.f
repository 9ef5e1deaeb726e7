rtl/coinc/brn_coinc_oldest.v
rtl/coinc/brn_coinc_tables.v
rtl/coinc/brn_coinc_match.v
rtl/coinc/brn_coinc_alloc.v
rtl/coinc/brn_coinc_result.v
rtl/coinc/brn_coinc_slot.v
rtl/coinc/brn_coinc_tracker.v
rtl/coinc/brn_coinc_close.v
rtl/coinc/brn_coinc_out.v
rtl/coinc/brn_coinc.v
