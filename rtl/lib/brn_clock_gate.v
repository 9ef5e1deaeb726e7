// ============================================================================
// brn_clock_gate.v : triplicated latch clock gate, behavioral model
// ============================================================================

module brn_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire force_on,
    output wire gclk
);

  localparam COPIES = 3;

  reg [COPIES-1:0] enable_latch;

  // ---- Enable latches ------------------------------------------------------------

  // Transparent while clk is low, so gclk never glitches
  /* verilator lint_off LATCH */  // the gate's own enable latches, the only latches in the design
  always @* begin
    if (!clk) enable_latch = {COPIES{enable || force_on}};
  end
  /* verilator lint_on LATCH */

  // ---- Vote ----------------------------------------------------------------------

  // The majority is positive unate, so three copies that switch together give no
  // glitch, and one upset copy is outvoted until it reloads in the next low phase
  wire [COPIES-1:0] gated = {COPIES{clk}} & enable_latch;

  assign gclk = (gated[0] && gated[1]) || (gated[0] && gated[2]) || (gated[1] && gated[2]);

endmodule
