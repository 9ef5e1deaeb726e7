// ============================================================================
// brn_tlm_hk.v : housekeeping request, skip count and snapshot
// ============================================================================

`include "brn_defs.vh"

module brn_tlm_hk (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      hk_due,
    input  wire [`BRN_HK_DATA_W-1:0] hk_data,
    input  wire                      start,
    input  wire [               5:0] word_index,
    output wire                      pending,
    output wire [              31:0] word,
    output wire                      hk_snapshot_pulse,
    output wire                      hk_skip_pulse
);

  // ---- Request -----------------------------------------------------------------

  reg pending_reg;
  reg snapshot_pulse_reg;
  reg skip_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg        <= 1'b0;
      snapshot_pulse_reg <= 1'b0;
      skip_pulse_reg     <= 1'b0;
    end else begin
      pending_reg        <= hk_due || (pending_reg && !start);
      snapshot_pulse_reg <= start;
      skip_pulse_reg     <= hk_due && pending_reg && !start;
    end
  end

  assign pending           = pending_reg;
  assign hk_snapshot_pulse = snapshot_pulse_reg;
  assign hk_skip_pulse     = skip_pulse_reg;

  // ---- Snapshot ------------------------------------------------------------------

  reg [`BRN_HK_DATA_W-1:0] snapshot_reg;

  always @(posedge clk) begin
    if (start) snapshot_reg <= hk_data;
  end

  assign word = snapshot_reg[32*word_index+:32];

endmodule
