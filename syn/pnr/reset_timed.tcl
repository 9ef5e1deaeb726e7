# ============================================================================
# reset_timed.tcl : reset paths timed again after the placement repair
# ============================================================================

unset_path_exceptions -from [get_ports rst_n]
