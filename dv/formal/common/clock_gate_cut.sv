// ============================================================================
// clock_gate_cut.sv : clock gate cut that always passes the clock
// ============================================================================

// Replaces brn_clock_gate in the unit proofs, which run on one clock. The cut
// passes every edge, so it asserts that the real gate would have passed it too,
// and a harness that leaves the request low fails instead of proving a unit that
// the real gate would have stopped.
module brn_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic force_on,
    output logic gclk
);

  assign gclk = clk;

  always_comb assert (enable || force_on);

endmodule
