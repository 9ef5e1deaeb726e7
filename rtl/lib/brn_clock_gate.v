// ============================================================================
// brn_clock_gate.v : latch-based clock gate, behavioral model
// ============================================================================

module brn_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire force_on,
    output wire gclk
);

  reg enable_latch;

  // Transparent while clk is low, so gclk never glitches
  /* verilator lint_off LATCH */  // the gate's own enable latch, the one latch in the design
  always @* begin
    if (!clk) enable_latch = enable || force_on;
  end
  /* verilator lint_on LATCH */

  assign gclk = clk && enable_latch;

endmodule
