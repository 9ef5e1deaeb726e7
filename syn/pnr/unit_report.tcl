# ============================================================================
# unit_report.tcl : corner slacks, cells and wiring of a routed unit
# ============================================================================

# Runs after the final report, on the extracted wires of the routed layout.
set report_file $::env(REPORTS_DIR)/unit_summary.rpt
set channel [open $report_file w]
close $channel

# ---- Slack at each corner ---------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report_file a]
    puts $channel "$check $corner"
    close $channel
    report_checks -path_delay $delay -scenes $corner -format slack_only -digits 3 >> $report_file
  }
}

# ---- Cells and area ---------------------------------------------------------

set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ne "CORE_SPACER"} {
    incr cells
  }
}

# ---- Wiring -----------------------------------------------------------------

# A signal net with two pins or more and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} { incr unrouted }
}

set channel [open $report_file a]
puts $channel "cells $cells"
close $channel
report_design_area >> $report_file
set channel [open $report_file a]
puts $channel "unrouted nets $unrouted"
close $channel
