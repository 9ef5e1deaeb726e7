// ============================================================================
// brn_clock_gate.v : triplicated clock gate on IHP SG13G2 ICG cells
// ============================================================================

module brn_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire force_on,
    output wire gclk
);

  wire open = enable || force_on;

  // ---- Gate cells ----------------------------------------------------------------

  wire gated_0;
  wire gated_1;
  wire gated_2;

  sg13g2_lgcp_1 u_icg_0 (
      .CLK (clk),
      .GATE(open),
      .GCLK(gated_0)
  );

  sg13g2_lgcp_1 u_icg_1 (
      .CLK (clk),
      .GATE(open),
      .GCLK(gated_1)
  );

  sg13g2_lgcp_1 u_icg_2 (
      .CLK (clk),
      .GATE(open),
      .GCLK(gated_2)
  );

  // ---- Vote ----------------------------------------------------------------------

  // One upset cell latch is outvoted until it reloads in the next low phase
  assign gclk = (gated_0 && gated_1) || (gated_0 && gated_2) || (gated_1 && gated_2);

endmodule
