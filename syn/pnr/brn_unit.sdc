# ============================================================================
# brn_unit.sdc : timing constraints of one unit laid out alone
# ============================================================================

# ---- Clocks -----------------------------------------------------------------

set clock_period  15.625
set clock_margin  0.40
set unit          $::env(DESIGN_NAME)

# Clock pin of each unit. A gated unit holds its own clock gate, so its clock tree,
# gate included, starts at its clk_free pin. Every unit's pin takes the clock of the
# clk pin of brn_top with no source latency: the wiring of brn_top brings the free
# clock to each of them. make gate-latency checks this table against brn_top in the
# synthesized netlist.
set unit_clocks [dict create \
  brn_ingress  clk \
  brn_shaper   clk \
  brn_coinc    clk \
  brn_feat     clk_free \
  brn_bnn      clk_free \
  brn_anom     clk_free \
  brn_hist     clk_free \
  brn_tlm      clk_free \
  brn_cfg      clk_free \
  brn_scrub    clk \
  brn_sel      clk \
  brn_sys      clk]

if {![dict exists $unit_clocks $unit]} {
  error "brn_unit.sdc: no clock pin for $unit"
}
set clock_pin [dict get $unit_clocks $unit]
if {[llength [get_ports -quiet $clock_pin]] != 1} {
  error "brn_unit.sdc: $unit has no port $clock_pin"
}

# Every port delay is given against clk_ref, the clock at the clk pin of brn_top,
# so a budget at a border holds for both units whatever their clocks.
create_clock -name clk_ref -period $clock_period

# The unit's clock is the same free clock at its own pin.
create_clock -name clk_free -period $clock_period [get_ports $clock_pin]
set unit_clock_names [get_clocks clk_free]

# The margin of the capturing clock also holds between clocks
set_clock_uncertainty $clock_margin [all_clocks]
set_clock_transition  0.15 $unit_clock_names

# ---- Ports of the block -----------------------------------------------------

# Ports that reach the pins of brn_top keep the specification's budget: 30 % of
# the period outside on each side and a hold of 0.5 ns, as for the whole block.
set block_ports [dict create \
  brn_ingress  {adc_data adc_frame} \
  brn_shaper   {} \
  brn_coinc    {} \
  brn_feat     {} \
  brn_bnn      {} \
  brn_anom     {} \
  brn_hist     {} \
  brn_tlm      {m_axis_tvalid m_axis_tready m_axis_tdata m_axis_tlast} \
  brn_cfg      {spi_sclk spi_cs_n spi_mosi spi_miso} \
  brn_scrub    {} \
  brn_sel      {sense_data sense_rail sense_strobe rail_en chan_en} \
  brn_sys      {pps irq s_axil_*}]

set block_input_max   [expr {0.30 * $clock_period}]
set block_input_min   0.50
set block_output_max  [expr {0.30 * $clock_period}]
set block_output_min  -0.50

# ---- Ports between units ----------------------------------------------------

# A path from one unit to another crosses two borders, so each side gets half of
# the period: the two budgets of a path then add up to one clock period. The hold
# figures are those of the block's ports, which both sides of a border assume.
set link_input_max    [expr {0.50 * $clock_period}]
set link_input_min    0.50
set link_output_max   [expr {0.50 * $clock_period}]
set link_output_min   -0.50

# ---- Handshakes between units -----------------------------------------------

# The scrub request, the table write, the event-log entry and the feature vector
# valid leave registers of their sender, while the receiver's ready is combinational from the request and
# goes straight to a register of the sender. Such a path crosses three borders,
# so it is split by edge time: the request is due at 30 % of the period and the
# ready at 60 %. Both sides of a border get the same edge, so no path through a
# handshake has more than one period. The ready of a table write is due at 65 %
# on the configuration engine, because brn_top ORs the readies of the units
# before they reach it. The page-buffer request and the upload command leave
# registers of the system unit (the request through its page check alone), and the
# upload accept, which the engine decodes from the command, goes straight to a
# register there. So both requests are due at 30 % and the accept at 60 %, as the
# other handshakes. The period
# parity, the bank in force, the period boundary, the header parity, the scrub
# period, the rail state and channel masks, the raw and log enables and the raw
# burst size are register state of their sending unit, due at 30 % on both sides.
set handshake_edges {
  s_scrub_valid      in   0.30
  s_scrub_addr       in   0.30
  s_scrub_ready      out  0.60
  scrub_req_valid    out  0.30
  scrub_req_addr     out  0.30
  scrub_req_pending  out  0.30
  scrub_req_ready    in   0.60
  cfg_wr_valid       in   0.30
  cfg_wr_bank        in   0.30
  cfg_wr_table       in   0.30
  cfg_wr_addr        in   0.30
  cfg_wr_data        in   0.30
  cfg_wr_ready       out  0.60
  cfg_wr_valid       out  0.30
  cfg_wr_bank        out  0.30
  cfg_wr_table       out  0.30
  cfg_wr_addr        out  0.30
  cfg_wr_data        out  0.30
  cfg_wr_ready       in   0.65
  m_log_valid        out  0.30
  m_log_data         out  0.30
  m_log_ready        in   0.60
  s_log_valid        in   0.30
  s_log_data         in   0.30
  s_log_ready        out  0.60
  pb_req_ready       out  0.60
  pb_req_valid       both 0.30
  pb_req_we          both 0.30
  pb_req_addr        both 0.30
  pb_req_wdata       both 0.30
  upl_cmd_valid      both 0.30
  upl_cmd_op         both 0.30
  upl_cmd_value      both 0.30
  upl_cmd_accept     both 0.60
  m_feat_valid       out  0.30
  s_feat_valid       in   0.30
  pb_req_ready       in   0.60
  cur_parity         both 0.30
  cur_bank           both 0.30
  boundary_pulse     both 0.30
  hdr_parity         both 0.30
  scrub_period       both 0.30
  rail_chmask        both 0.30
  rail_status        both 0.30
  raw_en             both 0.30
  raw_burst          both 0.30
  log_en             both 0.30
}

# Edge time of a port in a handshake, or an empty string
proc handshake_edge {port direction} {
  global handshake_edges
  set name [regsub {\[.*} [get_name $port] {}]
  foreach {pattern side edge} $handshake_edges {
    if {$name eq $pattern && ($side eq $direction || $side eq "both")} { return $edge }
  }
  return ""
}

# ---- Delays -----------------------------------------------------------------

if {![dict exists $block_ports $unit]} {
  error "brn_unit.sdc: no port list for $unit"
}
set block_names [concat rst_n [dict get $block_ports $unit]]

# Whether a port is one of the block's, by name without its bit index
proc block_port {port} {
  global block_names
  set name [regsub {\[.*} [get_name $port] {}]
  foreach pattern $block_names {
    if {[string match $pattern $name]} { return 1 }
  }
  return 0
}

set block_inputs  {}
set block_outputs {}
set link_inputs   {}
set link_outputs  {}
foreach port [all_inputs -no_clocks] {
  if {[block_port $port]} {
    lappend block_inputs $port
  } else {
    lappend link_inputs $port
  }
}
foreach port [all_outputs] {
  if {[block_port $port]} {
    lappend block_outputs $port
  } else {
    lappend link_outputs $port
  }
}

if {[llength $block_inputs]} {
  set_input_delay  -max $block_input_max  -clock clk_ref $block_inputs
  set_input_delay  -min $block_input_min  -clock clk_ref $block_inputs
}
if {[llength $block_outputs]} {
  set_output_delay -max $block_output_max -clock clk_ref $block_outputs
  set_output_delay -min $block_output_min -clock clk_ref $block_outputs
}
foreach port $link_inputs {
  set edge [handshake_edge $port in]
  if {$edge ne ""} {
    set_input_delay -max [expr {$edge * $clock_period}] -clock clk_ref $port
  } else {
    set_input_delay -max $link_input_max -clock clk_ref $port
  }
  set_input_delay -min $link_input_min -clock clk_ref $port
}
foreach port $link_outputs {
  set edge [handshake_edge $port out]
  if {$edge ne ""} {
    set_output_delay -max [expr {(1.0 - $edge) * $clock_period}] -clock clk_ref $port
  } else {
    set_output_delay -max $link_output_max -clock clk_ref $port
  }
  set_output_delay -min $link_output_min -clock clk_ref $port
}

set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
