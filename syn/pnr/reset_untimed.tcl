# ============================================================================
# reset_untimed.tcl : reset paths out of timing before placement
# ============================================================================

# The reset reaches thousands of registers on one net that is not buffered until
# the placement repair. Timed before then, that net alone would steer the repairs,
# so up to the placement repair data pins alone are timed.
set_false_path -from [get_ports rst_n]
