# ============================================================================
# brn_top.sdc : timing constraints of brn_top at 64 MHz
# ============================================================================

# ---- Clock ------------------------------------------------------------------

set clock_period  15.625
set clock_margin  0.40

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_margin [get_clocks clk]
set_clock_transition  0.15 [get_clocks clk]

# ---- Ports ------------------------------------------------------------------

# The neighbouring logic is taken to use 30 % of the period on each side of the
# ports and to need a hold of 0.5 ns, which the negative minimum output delay gives.
set data_inputs   [all_inputs -no_clocks]
set data_outputs  [all_outputs]

set input_max     [expr {0.30 * $clock_period}]
set input_min     0.50
set output_max    [expr {0.30 * $clock_period}]
set output_min    -0.50

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk $data_outputs
set_output_delay -min $output_min -clock clk $data_outputs

set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.02 $data_outputs
