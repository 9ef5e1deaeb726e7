// ============================================================================
// brn_clock_gate.v : clock gate on the IHP SG13G2 ICG cell
// ============================================================================

module brn_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire force_on,
    output wire gclk
);

  sg13g2_lgcp_1 u_icg (
      .CLK (clk),
      .GATE(enable || force_on),
      .GCLK(gclk)
  );

endmodule
