// ============================================================================
// netlist_icg.v : ICG cell model for netlist simulation
// ============================================================================

module sg13g2_lgcp_1 (
    output wire GCLK,
    input  wire CLK,
    input  wire GATE
);

  reg enable_latch;

  /* verilator lint_off LATCH */
  always @* begin
    if (!CLK) enable_latch = GATE;
  end
  /* verilator lint_on LATCH */

  assign GCLK = CLK && enable_latch;

endmodule
