# ============================================================================
# gate_latency.tcl : gate path of brn_sys and clock pins of brn_top
# ============================================================================

set pnr_dir [file dirname [file normalize [info script]]]
set report  $::env(REPORT)
set ::env(DESIGN_NAME) brn_sys

# ---- Corners ----------------------------------------------------------------

# The layout flow times with the Liberty files of its platform and the port-path
# scripts with those of the PDK. The two differ in revision, so each run takes one
# set (LIBRARIES) and the Makefile measures both.
set library_folders [dict create \
  pdk  $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib \
  flow $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib]
set libraries $::env(LIBRARIES)
if {![dict exists $library_folders $libraries]} {
  error "gate_latency.tcl: unknown library set '$libraries'"
}

set corner_files {
  slow sg13g2_stdcell_slow_1p08V_125C.lib
  fast sg13g2_stdcell_fast_1p32V_m40C.lib
}
set corners [dict keys $corner_files]
define_corners {*}$corners
foreach {corner file} $corner_files {
  read_liberty -corner $corner [dict get $library_folders $libraries]/$file
}

read_verilog $::env(SYS_NETLIST)
link_design brn_sys
read_sdc $pnr_dir/brn_unit.sdc
foreach corner $corners {
  read_spef -corner $corner $::env(SYS_SPEF)
}
set_propagated_clock [get_clocks clk_free]

set errors {}

# ---- Gate path --------------------------------------------------------------

# The output delay only makes the clock network up to each gclk pin a timed path,
# whose arrival is the gate path. The free clock has no source latency, so its
# rising edge leaves the clk pin at 0.
set gate_ports [lsort -dictionary [lmap port [get_ports -quiet gclk*] {get_full_name $port}]]
if {![llength $gate_ports]} {
  error "gate_latency.tcl: brn_sys has no gclk pins"
}
set_output_delay 0 -clock clk_free [get_ports gclk*]

# Unit driven by each gclk pin, from the clock table of the constraints
array set unit_of {}
dict for {module pins} $unit_clocks {
  foreach {pin source} $pins {
    if {$source ne "free"} { set unit_of($source) $module }
  }
}

set rows {}
set measured_min ""
set measured_max ""
foreach port $gate_ports {
  set unit [expr {[info exists unit_of($port)] ? $unit_of($port) : "-"}]
  if {$unit eq "-"} {
    lappend errors "$port of brn_sys drives no unit of the clock table"
  }
  foreach corner $corners {
    set row [list $port $unit $corner $libraries]
    foreach delay {min max} {
      set paths [find_timing_paths -rise_to [get_ports $port] -path_delay $delay -scenes $corner]
      if {[llength $paths] != 1} {
        lappend errors "$port $corner $delay: no path from clk"
        lappend row -
        continue
      }
      set points [get_property $paths points]
      set start  [lindex $points 0]
      set launch [get_property $start arrival]
      if {[get_full_name [get_property $paths startpoint]] ne "clk" || abs($launch) > 1e-6} {
        lappend errors "$port $corner $delay: path does not start at the rising edge of clk"
        lappend row -
        continue
      }
      set figure [expr {[get_property [lindex $points end] arrival] - $launch}]
      if {$figure < $gate_path_min || $figure > $gate_path_max} {
        lappend errors [format "%s %s %s: %.3f ns outside the budget" $port $corner $delay $figure]
      }
      if {$measured_min eq "" || $figure < $measured_min} { set measured_min $figure }
      if {$measured_max eq "" || $figure > $measured_max} { set measured_max $figure }
      lappend row [format %.3f $figure]
    }
    lappend rows $row
  }
}

# ---- Clock pins of brn_top --------------------------------------------------

# Each unit instance of the synthesized brn_top, with the net on each of its pins
set channel [open $::env(TOP_NETLIST) r]
set text [read $channel]
close $channel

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

proc instances_of {module} {
  global instances
  set found {}
  dict for {instance fields} $instances {
    if {[dict get $fields module] eq $module} { lappend found $instance }
  }
  return $found
}

# Net on bit index of a bus connection, written as a concatenation or a name
proc bus_bit {connection index} {
  if {[string index $connection 0] eq "\{"} {
    set bits [lreverse [lmap bit [split [string trim $connection "{} "] ,] {string trim $bit}]]
    return [expr {$index < [llength $bits] ? [lindex $bits $index] : ""}]
  }
  return "$connection\[$index\]"
}

set system [instances_of brn_sys]
if {[llength $system] != 1} {
  error "gate_latency.tcl: [llength $system] instances of brn_sys in brn_top"
}
set system_pins [dict get $instances [lindex $system 0] pins]
set gate_bus    [expr {[dict exists $system_pins gclk] ? [dict get $system_pins gclk] : ""}]

set pin_rows {}
dict for {instance fields} $instances {
  set module [dict get $fields module]
  if {![dict exists $unit_clocks $module]} {
    lappend errors "$instance ($module) has no clock pins in the constraints"
  }
}
dict for {module table} $unit_clocks {
  set found [instances_of $module]
  if {[llength $found] != 1} {
    lappend errors "[llength $found] instances of $module in brn_top"
    continue
  }
  set instance [lindex $found 0]
  set pins [dict get $instances $instance pins]

  # Every clock pin of the instance must be in the table
  foreach pin [dict keys $pins] {
    if {[regexp {^clk(_\w+)?$} $pin] && ![dict exists $table $pin]} {
      lappend errors "$instance.$pin is not in the clock table"
    }
  }

  foreach {pin source} $table {
    set net [expr {[dict exists $pins $pin] ? [dict get $pins $pin] : ""}]
    if {$source eq "free"} {
      set expected clk
    } elseif {[regexp {^gclk\[(\d+)\]$} $source -> index] && $gate_bus ne ""} {
      set expected [bus_bit $gate_bus $index]
    } else {
      set expected ""
    }
    set check [expr {$net ne "" && $net eq $expected ? "ok" : "MISMATCH"}]
    if {$check ne "ok"} {
      lappend errors "$instance.$pin is on '$net', the table gives $source ('$expected')"
    }
    lappend pin_rows [list $module $pin $source $net $check]
  }
}

# ---- Report -----------------------------------------------------------------

set channel [open $report w]
puts $channel "gate path of brn_sys, rising edge from clk to each gclk pin, ns"
puts $channel [format "%-9s %-12s %-6s %-10s %7s %7s" port unit corner libraries min max]
foreach row $rows {
  puts $channel [format "%-9s %-12s %-6s %-10s %7s %7s" {*}$row]
}
puts $channel ""
if {$measured_min ne ""} {
  puts $channel [format "measured  %.3f to %.3f ns" $measured_min $measured_max]
}
puts $channel [format "budget    %.3f to %.3f ns (gate_path_min, gate_path_max)" $gate_path_min $gate_path_max]
puts $channel [format "latency   %.3f to %.3f ns with the wiring of brn_top (%.3f ns either way)" \
                 $gated_latency_early $gated_latency_late $top_wire_skew]
puts $channel ""
puts $channel "clock pins of the units in brn_top"
puts $channel [format "%-12s %-9s %-9s %-14s %s" unit pin clock net check]
foreach row $pin_rows {
  puts $channel [format "%-12s %-9s %-9s %-14s %s" {*}$row]
}
puts $channel ""
foreach message $errors {
  puts $channel "error: $message"
}
if {[llength $errors]} {
  puts $channel "gate-latency failed: [llength $errors] errors"
} else {
  puts $channel "gate-latency passed"
}
close $channel

if {[llength $errors]} {
  error "gate-latency failed: [llength $errors] errors, see $report"
}
