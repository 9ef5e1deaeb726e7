# ============================================================================
# libraries.tcl : Liberty files of the timing corners, read by the timing scripts
# ============================================================================

# Standard-cell file and SRAM macro suffix of each corner
set corner_libraries [dict create \
  slow {sg13g2_stdcell_slow_1p08V_125C.lib _slow_1p08V_125C.lib} \
  fast {sg13g2_stdcell_fast_1p32V_m40C.lib _fast_1p32V_m55C.lib}]

# Defines the given corners and reads for each the standard cells from cell_folder
# and, from the PDK, the SRAM macros that the netlist instantiates.
proc read_corner_libraries {netlist cell_folder corners} {
  global corner_libraries
  foreach corner $corners {
    if {![dict exists $corner_libraries $corner]} {
      error "libraries.tcl: unknown corner '$corner'"
    }
  }
  set macro_folder $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
  set channel [open $netlist r]
  set macros [lsort -unique [regexp -all -inline {RM_IHPSG13_[0-9A-Za-z_]+} [read $channel]]]
  close $channel

  define_corners {*}$corners
  foreach corner $corners {
    lassign [dict get $corner_libraries $corner] cell_file macro_suffix
    read_liberty -corner $corner $cell_folder/$cell_file
    foreach macro $macros {
      read_liberty -corner $corner $macro_folder/$macro$macro_suffix
    }
  }
}
