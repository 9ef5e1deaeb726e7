# ============================================================================
# synth.tcl : gatesyn synthesis at the IHP SG13G2 slow corner
# ============================================================================

lassign $argv top file_list sdc_file out_dir threads kept_modules

set pdk       $env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cell_lib  $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set sram_libs [lsort [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]]
set tech_lef  $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
set cell_lef  $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
set sram_lefs [lsort [glob $pdk/sg13g2_sram/lef/RM_IHPSG13_*.lef]]

# ---- File list --------------------------------------------------------------

# Reads a Verilator-style list: sources, +incdir+, +define+ and nested -f.
proc read_file_list {path} {
  global sources includes defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all {/\*.*?\*/} $text { } text
  regsub -all -line {//.*$} $text { } text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index]
    } elseif {[string match {+incdir+*} $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} { lappend includes $folder }
      }
    } elseif {[string match {+define+*} $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} { lappend defines $define }
      }
    } elseif {[regexp {\.s?v$} $word]} {
      lappend sources $word
    } else {
      error "$path: cannot read '$word'"
    }
  }
}

set sources  {}
set includes {}
set defines  {}
read_file_list $file_list

# ---- Libraries --------------------------------------------------------------

# The cell library comes first because it sets the units.
set_thread_count $threads
read_liberty $cell_lib
read_liberty {*}$sram_libs
read_lef -tech $tech_lef
read_lef -library $cell_lef {*}$sram_lefs

# Barred as in the layout platform, but for the ICG cell, which the clock gate
# wrapper instantiates by name.
set_dont_use {sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# ---- Design -----------------------------------------------------------------

set read_options [list -top $top]
foreach folder $includes { lappend read_options -include $folder }
foreach define $defines { lappend read_options -define $define }

# The units keep their borders and ports, so the netlist can be proved unit by unit.
if {[llength $kept_modules]} { set_keep_hierarchy -in_place {*}$kept_modules }
read_rtl {*}$read_options {*}$sources
set_design_rules -same_polarity
set_reset_inputs rst_n
read_sdc $sdc_file

# The build aims at 12 ns because the pre-repair timing that the make gate reads is
# about 4 ns more pessimistic than the layout estimate; every report still times
# the netlist against the 15.625 ns clock of the SDC.
synthesize -period 12

# ---- Results ----------------------------------------------------------------

file mkdir $out_dir
write_netlist $out_dir/$top.v
write_netlist -flat $out_dir/${top}_flat.v
report_results                  > $out_dir/results.rpt
report_estimate -path_count 4   > $out_dir/estimate.rpt
report_checks -path_count 20    > $out_dir/timing.rpt
report_cell_usage               > $out_dir/cells.rpt
report_design_area              > $out_dir/area.rpt
report_memories                 > $out_dir/memories.rpt
report_self_check               > $out_dir/self_check.rpt
