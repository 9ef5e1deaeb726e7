# ============================================================================
# gate_latency.tcl : unit clock pins and gated clock trees
# ============================================================================

set pnr_dir [file dirname [file normalize [info script]]]
set check   $::env(CHECK)
set report  $::env(REPORT)
set errors  {}

proc finish {title} {
  global report errors
  set channel [open $report a]
  puts $channel ""
  foreach message $errors {
    puts $channel "error: $message"
  }
  if {[llength $errors]} {
    puts $channel "$title failed: [llength $errors] errors"
  } else {
    puts $channel "$title passed"
  }
  close $channel
  if {[llength $errors]} {
    error "$title failed: [llength $errors] errors, see $report"
  }
}

# ---- Clock table ------------------------------------------------------------

# The SDC needs a linked unit, so the table is taken from its text.
proc read_unit_clocks {} {
  global pnr_dir
  set channel [open $pnr_dir/brn_unit.sdc r]
  set text [read $channel]
  close $channel
  if {![regexp {\nset unit_clocks \[dict create([^\]]*)\]} $text -> body]} {
    error "gate_latency.tcl: no unit_clocks table in brn_unit.sdc"
  }
  set table [string map [list "\\\n" " "] $body]
  if {[llength $table] == 0 || [llength $table] % 2} {
    error "gate_latency.tcl: cannot read the unit_clocks table of brn_unit.sdc"
  }
  return [dict create {*}$table]
}

# ============================================================================
# Clock pins of brn_top
# ============================================================================

if {$check eq "pins"} {
  set unit_clocks [read_unit_clocks]
  set gated_units [lmap unit $::env(GATED_UNITS) {string cat brn_ $unit}]

  set channel [open $::env(TOP_NETLIST) r]
  set text [read $channel]
  close $channel

  if {![regexp {\n\s*input\s+clk\s*;} $text]} {
    lappend errors "brn_top has no input clk"
  }

  # Each unit instance with the net on each of its pins
  set instances [dict create]
  set current ""
  foreach line [split $text \n] {
    if {$current eq ""} {
      if {[regexp {^\s*(brn_\w+)\s+(\S+)\s*\($} $line -> module instance]} {
        set current $instance
        set body ""
        dict set instances $instance module $module
      }
      continue
    }
    if {[regexp {^\s*\);} $line]} {
      set pins [dict create]
      foreach {match pin net} [regexp -all -inline {\.(\w+)\s*\(([^()]*)\)} $body] {
        dict set pins $pin [string trim $net]
      }
      dict set instances $current pins $pins
      set current ""
      continue
    }
    append body $line
  }
  if {![dict size $instances]} {
    lappend errors "no unit instance found in brn_top"
  }

  dict for {instance fields} $instances {
    set module [dict get $fields module]
    if {![dict exists $unit_clocks $module]} {
      lappend errors "$instance ($module) has no clock pin in the constraints"
    }
  }

  # Units whose clock pin is clk_free hold a gate, and each one must be timed
  dict for {module pin} $unit_clocks {
    set listed [expr {[lsearch -exact $gated_units $module] >= 0}]
    if {($pin eq "clk_free") != $listed} {
      lappend errors "$module takes its clock at $pin, but GATED_UNITS [expr {$listed ? "names" : "lacks"}] it"
    }
  }

  set rows {}
  dict for {module clock_pin} $unit_clocks {
    set found {}
    dict for {instance fields} $instances {
      if {[dict get $fields module] eq $module} { lappend found $instance }
    }
    if {[llength $found] != 1} {
      lappend errors "[llength $found] instances of $module in brn_top"
      lappend rows [list $module $clock_pin - MISSING]
      continue
    }
    set instance [lindex $found 0]
    set pins [dict get $instances $instance pins]

    set net -
    set result ok
    if {![dict exists $pins $clock_pin]} {
      lappend errors "$instance has no pin $clock_pin"
      set result MISSING
    } else {
      set net [dict get $pins $clock_pin]
      if {$net ne "clk"} {
        lappend errors "$instance.$clock_pin is on '$net', not on clk"
        set result MISMATCH
      }
    }

    # No other pin may take a clock
    dict for {pin other} $pins {
      if {$pin eq $clock_pin} { continue }
      if {[regexp {^g?clk(_\w+)?$} $pin]} {
        lappend errors "$instance.$pin is a clock pin that the constraints do not name"
        if {$result eq "ok"} { set result MISMATCH }
      }
      if {$other eq "clk"} {
        lappend errors "$instance.$pin is on clk"
        if {$result eq "ok"} { set result MISMATCH }
      }
    }
    lappend rows [list $module $clock_pin $net $result]
  }

  set channel [open $report w]
  puts $channel "clock pins of the units in brn_top"
  puts $channel [format "%-12s %-9s %-14s %s" unit pin net check]
  foreach row $rows {
    puts $channel [format "%-12s %-9s %-14s %s" {*}$row]
  }
  close $channel
  finish "clock pins"
  exit
}

if {$check ne "tree"} {
  error "gate_latency.tcl: unknown check '$check'"
}

# ============================================================================
# Clock tree of a gated unit
# ============================================================================

set unit    $::env(DESIGN_NAME)
set corner  $::env(CORNER)
set netlist $::env(UNIT_NETLIST)

set unit_clocks [read_unit_clocks]
set clock_pin   [expr {[dict exists $unit_clocks $unit] ? [dict get $unit_clocks $unit] : "-"}]
if {$clock_pin ne "clk_free"} {
  error "gate_latency.tcl: $unit takes its clock at $clock_pin, so it holds no gate"
}

# ---- Libraries --------------------------------------------------------------

# The layout flow times with the cell libraries of its platform and the port-path
# scripts with those of the PDK. The two differ in revision, so each run takes one
# set (LIBRARIES) and the Makefile measures both. The flow takes the SRAM macros
# from the PDK in either case.
set library_folders [dict create \
  pdk  $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib \
  flow $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib]

set libraries $::env(LIBRARIES)
if {![dict exists $library_folders $libraries]} {
  error "gate_latency.tcl: unknown library set '$libraries'"
}

# The timer gives a pin's arrival over all corners, so each run has one corner.
source $pnr_dir/libraries.tcl
read_corner_libraries $netlist [dict get $library_folders $libraries] [list $corner]

read_verilog $netlist
link_design $unit
read_sdc $pnr_dir/brn_unit.sdc
read_spef -corner $corner $::env(UNIT_SPEF)
set_propagated_clock [get_clocks clk_free]

# Arrivals are only searched by a report, and reading one before that crashes
# the timer, so the tool's own latency report comes first, into the log.
report_clock_latency -clocks clk_free -include_internal_latency -digits 3

# ---- Rising edge at a pin ---------------------------------------------------

# Latest or earliest rising arrival at a pin, in ns, and its path from the clock
# pin, or an empty list when no such path is found
proc rise_arrival {pin limit} {
  global clock_pin
  set vertex [lindex [$pin vertices] 0]
  set path [sta::vertex_worst_arrival_path_rf $vertex rise $limit]
  if {$path eq "NULL" || $path eq ""} {
    return {}
  }
  set start [$path start_path]
  if {[get_full_name [$start pin]] ne $clock_pin || [$start edge] ne "^"} {
    return {}
  }
  set delay [sta::time_sta_ui [expr {[$path arrival] - [$start arrival]}]]
  return [list $delay [lmap point [$path pins] {get_full_name $point}]]
}

proc output_pins {cell} {
  return [get_pins -quiet -of_objects $cell -filter "direction == output"]
}

proc input_loads {pin} {
  set loads {}
  foreach load [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin]] {
    if {[get_property $load direction] eq "input"} { lappend loads $load }
  }
  return $loads
}

proc is_register {cell} {
  foreach pin [get_pins -quiet -of_objects $cell] {
    if {[get_property $pin is_register_clock]} { return 1 }
  }
  return 0
}

# ---- Gate and vote ----------------------------------------------------------

set gate_cells [lsort [lmap cell [get_cells -quiet u_gate.*] {get_full_name $cell}]]
if {[llength $gate_cells] != 3} {
  lappend errors "u_gate holds [llength $gate_cells] cells, not three: $gate_cells"
}

# Output pins in the cone of a gate cell, up to the registers
proc clock_cone {cell} {
  set cone [dict create]
  set front [output_pins $cell]
  while {[llength $front]} {
    set next {}
    foreach pin $front {
      foreach load [input_loads $pin] {
        set load_cell [get_cells -of_objects $load]
        if {[is_register $load_cell]} { continue }
        foreach output [output_pins $load_cell] {
          set name [get_full_name $output]
          if {![dict exists $cone $name]} {
            dict set cone $name 1
            lappend next $output
          }
        }
      }
    }
    set front $next
  }
  return $cone
}

# The vote output is the pin in all three cones that no other such pin drives.
set votes {}
if {[llength $gate_cells] == 3} {
  set cones [lmap name $gate_cells {clock_cone [get_cells $name]}]
  set common {}
  foreach name [dict keys [lindex $cones 0]] {
    if {[dict exists [lindex $cones 1] $name] && [dict exists [lindex $cones 2] $name]} {
      lappend common $name
    }
  }
  set common_set [dict create {*}[concat {*}[lmap name $common {list $name 1}]]]
  foreach name $common {
    set first 1
    foreach input [get_pins -quiet -of_objects [get_cells -of_objects [get_pins $name]] -filter "direction == input"] {
      foreach driver [get_pins -quiet -of_objects [get_nets -quiet -of_objects $input]] {
        if {[get_property $driver direction] eq "output" && [dict exists $common_set [get_full_name $driver]]} {
          set first 0
        }
      }
    }
    if {$first} { lappend votes $name }
  }
}

set vote ""
set gate_path {}
if {[llength $gate_cells] == 3 && [llength $votes] != 1} {
  lappend errors "[llength $votes] pins behind all three gate cells, not one: $votes"
} elseif {[llength $votes] == 1} {
  set vote [lindex $votes 0]
  foreach limit {min max} {
    set arrival [rise_arrival [get_pins $vote] $limit]
    if {![llength $arrival]} {
      lappend errors "$vote: no $limit path from the rising edge of $clock_pin"
      continue
    }
    lassign $arrival delay points
    set through [lsearch -all -inline -regexp $points {^u_gate\.[^/]+/}]
    if {![llength $through]} {
      lappend errors "$vote: the $limit path passes no gate cell"
    }
    dict set gate_path $limit [list $delay [file dirname [lindex $through end]]]
  }
}

# ---- Registers --------------------------------------------------------------

# Clock pins of the registers and memories behind the vote
set gated_pins {}
if {$vote ne ""} {
  set seen [dict create]
  set front [list [get_pins $vote]]
  while {[llength $front]} {
    set next {}
    foreach pin $front {
      foreach load [input_loads $pin] {
        set name [get_full_name $load]
        if {[dict exists $seen $name]} { continue }
        dict set seen $name 1
        if {[get_property $load is_register_clock]} {
          lappend gated_pins $name
          continue
        }
        set cell [get_cells -of_objects $load]
        if {[is_register $cell]} { continue }
        lappend next {*}[output_pins $cell]
      }
    }
    set front $next
  }
}
if {![llength $gated_pins]} {
  lappend errors "no register clock pin behind the gate"
}

# The others take the free clock before the gate.
set free_pins {}
set gated_set [dict create]
foreach name $gated_pins { dict set gated_set $name 1 }
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  if {![dict exists $gated_set $name]} { lappend free_pins $name }
}

# Only the configuration engine keeps registers on the free clock, its triplicated
# state and bank-release wait. A register of another unit that bypasses the gate is
# a fault.
if {[llength $free_pins] && $unit ne "brn_cfg"} {
  lappend errors "[llength $free_pins] register clock pins on the free clock, first [lindex $free_pins 0]"
}

# Earliest and latest rising arrival over a set of clock pins
proc latency_range {pins} {
  global errors clock_pin
  set range [dict create min {} max {}]
  foreach name $pins {
    foreach limit {min max} {
      set arrival [rise_arrival [get_pins $name] $limit]
      if {![llength $arrival]} {
        lappend errors "$name: no $limit path from the rising edge of $clock_pin"
        continue
      }
      set delay [lindex $arrival 0]
      set best [dict get $range $limit]
      if {![llength $best] || ($limit eq "min" ? $delay < [lindex $best 0] : $delay > [lindex $best 0])} {
        dict set range $limit [list $delay $name]
      }
    }
  }
  return $range
}

set gated_range [latency_range $gated_pins]
set free_range  [latency_range $free_pins]

# ---- Report -----------------------------------------------------------------

# expr would turn 0.000 into 0.0, so the figures are formatted under if.
proc figure {range limit} {
  set entry [dict get $range $limit]
  if {[llength $entry]} {
    return [format %.3f [lindex $entry 0]]
  }
  return -
}

proc where {range limit} {
  set entry [dict get $range $limit]
  if {[llength $entry]} {
    return [lindex $entry 1]
  }
  return -
}

set channel [open $report w]
puts $channel "$unit, $corner corner, $libraries libraries, rising edge from $clock_pin, ns"
puts $channel ""
puts $channel "gate cells  $gate_cells"
puts $channel "vote output [expr {$vote eq "" ? "-" : $vote}]"
foreach limit {min max} {
  if {[dict exists $gate_path $limit]} {
    lassign [dict get $gate_path $limit] delay through
    puts $channel [format "gate path %s  %.3f through %s" $limit $delay $through]
  }
}
puts $channel ""
puts $channel [format "%-22s %8s %8s %8s" registers count min max]
foreach {label range count} [list "behind the gate" $gated_range [llength $gated_pins] \
                                 "on the free clock" $free_range [llength $free_pins]] {
  puts $channel [format "%-22s %8d %8s %8s" $label $count [figure $range min] [figure $range max]]
}
puts $channel ""
foreach {label range} [list gated $gated_range free $free_range] {
  foreach limit {min max} {
    puts $channel "$label $limit at [where $range $limit]"
  }
}

# One line of figures for the Makefile's table
set gate_figures {}
foreach limit {min max} {
  if {[dict exists $gate_path $limit]} {
    lappend gate_figures [format %.3f [lindex [dict get $gate_path $limit] 0]]
  } else {
    lappend gate_figures -
  }
}
puts $channel ""
puts $channel [join [list row $unit $corner $libraries {*}$gate_figures \
                       [llength $gated_pins] [figure $gated_range min] [figure $gated_range max] \
                       [llength $free_pins] [figure $free_range min] [figure $free_range max]]]
close $channel

finish "gate-latency"
