// ============================================================================
// brn_conservation_checker.sv : every trigger retired once, at the top level
// ============================================================================

`include "brn_defs.vh"

module brn_conservation_checker (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   boundary_pulse,
    input logic                   cur_parity,
    input logic                   created_valid,
    input logic                   created_parity,
    input logic                   created_deadtime,
    input logic                   coinc_fate_valid,
    input logic                   coinc_fate_ready,
    input logic [`BRN_FATE_W-1:0] coinc_fate_data,
    input logic                   bnn_fate_valid,
    input logic                   bnn_fate_ready,
    input logic                   bnn_fate_parity,
    input logic                   half_closed_valid,
    input logic                   half_closed_parity,
    input logic                   half_valid,
    input logic                   half_parity,
    input logic                   half_flush
);

  localparam int COUNT_W = 24;

  // ---- Open triggers per parity ----------------------------------------------------

  // A created trigger is retired by one fate on the coincidence or classifier link
  // (NOCOINC is no trigger), or at once when the overflow tracker gives it dead time.
  wire coinc_retires = coinc_fate_valid && coinc_fate_ready &&
      coinc_fate_data[`BRN_FATE_W-2:0] != `BRN_CNT_NOCOINC;
  wire bnn_retires = bnn_fate_valid && bnn_fate_ready;

  logic signed [COUNT_W-1:0] open_count[2];
  logic [1:0] flushed_reg;

  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    wire created = created_valid && created_parity == parity;
    wire closing = half_closed_valid && half_closed_parity == parity;
    wire flushing = closing && half_valid && half_parity == parity && half_flush;

    logic signed [COUNT_W-1:0] count_next;

    always_comb begin
      count_next = open_count[parity];
      if (created) count_next = count_next + 1;
      if (coinc_retires && coinc_fate_data[`BRN_FATE_W-1] == parity) count_next = count_next - 1;
      if (bnn_retires && bnn_fate_parity == parity) count_next = count_next - 1;
      if (created && created_deadtime) count_next = count_next - 1;
    end

    // A half closed by the time-out drops what arrives for it later, so its count
    // restarts at the close and is judged again from its next period.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_count[parity]  <= '0;
        flushed_reg[parity] <= 1'b0;
      end else begin
        open_count[parity] <= closing ? '0 : count_next;
        if (flushing) flushed_reg[parity] <= 1'b1;
        else if (boundary_pulse && cur_parity == parity) flushed_reg[parity] <= 1'b0;
      end
    end

    // No trigger is retired twice or without being created
    assert property (@(posedge clk) disable iff (!rst_n) !flushed_reg[parity] |-> count_next >= 0)
    else $error("parity %0d: more fates than created triggers", parity);

    // A half that closes normally has retired every trigger it created
    assert property (@(posedge clk) disable iff (!rst_n) closing && !flushing |-> count_next == 0)
    else $error("parity %0d closes with %0d triggers not retired", parity, count_next);
  end

endmodule
