# ============================================================================
# port_paths.tcl : unregistered paths from unit inputs to outputs
# ============================================================================

# Run with OpenSTA on one unit of the synthesized netlist, before layout:
#   DESIGN_NAME=brn_sys UNIT_NETLIST=netlist.v REPORT=paths.rpt sta -exit port_paths.tcl
# Wires are not estimated then, so the slacks are those of the cells alone. With
# UNIT_SPEF naming the extracted wires of a routed netlist, they are timed too.

set unit     $::env(DESIGN_NAME)
set netlist  $::env(UNIT_NETLIST)
set report   $::env(REPORT)
set pnr_dir  [file dirname [file normalize [info script]]]
set lib_root $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# ---- Corners ----------------------------------------------------------------

source $pnr_dir/libraries.tcl
read_corner_libraries $netlist $lib_root/sg13g2_stdcell/lib {slow fast}

read_verilog $netlist
link_design $unit
read_sdc $pnr_dir/brn_unit.sdc
if {[info exists ::env(UNIT_SPEF)] && $::env(UNIT_SPEF) ne ""} {
  foreach corner {slow fast} {
    read_spef -corner $corner $::env(UNIT_SPEF)
  }
}

# ---- Paths ------------------------------------------------------------------

# Every output bit reached from an input is listed by port name, without the bit
# index, with the worst slack of each check and corner and the bits it covers.
proc port_name {pin} {
  return [regsub {\[[0-9]+\]$} [get_full_name $pin] {}]
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
array set slack_of {}
array set bits_of {}

foreach {check delay} {setup max hold min} {
  foreach corner {slow fast} {
    set paths [find_timing_paths -from $inputs -to $outputs -path_delay $delay -scenes $corner \
                 -group_path_count 100000 -endpoint_path_count 64 -unique_paths_to_endpoint]
    foreach path $paths {
      set endpoint [get_full_name [get_property $path endpoint]]
      set pair     [list [port_name [get_property $path startpoint]] [port_name [get_property $path endpoint]]]
      set slack    [get_property $path slack]
      set field    [list $pair $check $corner]
      if {![info exists slack_of($field)] || $slack < $slack_of($field)} {
        set slack_of($field) $slack
      }
      set bits_of($pair,$endpoint) 1
    }
  }
}

# ---- Report -----------------------------------------------------------------

set pairs {}
foreach field [array names slack_of] {
  lappend pairs [lindex $field 0]
}
set pairs [lsort -unique $pairs]

set channel [open $report w]
puts $channel [format "%-28s %-28s %9s %9s %9s %9s %6s" \
                 input output setup_slow setup_fast hold_slow hold_fast bits]
foreach pair $pairs {
  set row $pair
  foreach {check corner} {setup slow setup fast hold slow hold fast} {
    set field [list $pair $check $corner]
    if {[info exists slack_of($field)]} {
      lappend row [format %.3f $slack_of($field)]
    } else {
      lappend row -
    }
  }
  lappend row [llength [array names bits_of "$pair,*"]]
  puts $channel [format "%-28s %-28s %9s %9s %9s %9s %6s" {*}$row]
}
puts $channel "pairs [llength $pairs]"
close $channel
