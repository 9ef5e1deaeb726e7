// ============================================================================
// brn_coinc_tracker.v : slotless overflow tracker
// ============================================================================

`include "brn_defs.vh"

module brn_coinc_tracker (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      open_now,
    input  wire [`BRN_NUM_LANES-1:0] open_lanes,
    input  wire [`BRN_NUM_LANES-1:0] join_lanes,
    input  wire [   `BRN_LANE_W-1:0] group_slot,
    input  wire [    `BRN_TAG_W-1:0] group_tag,
    input  wire [               1:0] bank_ue,
    input  wire [              23:0] wmax_flat,
    input  wire [              13:0] tau,
    input  wire                      record_take,
    output wire                      tracker_open,
    output wire [   `BRN_TICK_W-1:0] tracker_t0,
    output wire                      tracker_bank,
    output wire                      record_valid,
    output wire [`BRN_PATTERN_W-1:0] record_pattern,
    output wire                      record_bank,
    output wire                      record_parity,
    output wire                      record_ue,
    output wire [               1:0] holds
);

  localparam NUM_LANES = `BRN_NUM_LANES;
  localparam PATTERN_W = `BRN_PATTERN_W;
  localparam WINDOW_W = 12;
  localparam AGE_W = 14;

  function [PATTERN_W-1:0] lane_layers;
    input [NUM_LANES-1:0] lanes;
    input [`BRN_LANE_W-1:0] index;
    begin
      lane_layers = {PATTERN_W{1'b0}};
      if (lanes[0]) lane_layers[0] = 1'b1;
      if (lanes[1]) lane_layers[(index<2'd2)?0 : 1] = 1'b1;
      if (lanes[2]) lane_layers[1] = 1'b1;
      if (lanes[3]) lane_layers[2+index] = 1'b1;
    end
  endfunction

  // ---- Tracker -------------------------------------------------------------

  reg open_reg;
  reg [`BRN_TAG_W-1:0] tag_reg;
  reg [PATTERN_W-1:0] pattern_reg;
  reg ue_reg;

  reg record_valid_reg;
  reg [PATTERN_W-1:0] record_pattern_reg;
  reg record_bank_reg;
  reg record_parity_reg;
  reg record_ue_reg;

  // The tracker after this tick's joins or opening
  wire next_open = open_reg || open_now;
  wire [`BRN_TAG_W-1:0] next_tag = open_reg ? tag_reg : group_tag;
  wire next_bank = next_tag[`BRN_TAG_BANK];
  wire [PATTERN_W-1:0] next_pattern = open_reg ? (pattern_reg | lane_layers(
      join_lanes, group_slot
  )) : lane_layers(
      open_lanes, group_slot
  );
  wire next_ue = (open_reg && ue_reg) || bank_ue[next_bank];

  // Handed to the close stage once no later trigger can fall in its window,
  // so the next overflow trigger finds the tracker free.
  wire [AGE_W-1:0] age = tau - next_tag[AGE_W-1:0];
  wire [WINDOW_W-1:0] wmax = next_bank ? wmax_flat[2*WINDOW_W-1:WINDOW_W] : wmax_flat[WINDOW_W-1:0];
  wire window_done = (age > {{(AGE_W - WINDOW_W) {1'b0}}, wmax});
  wire record_free = !record_valid_reg || record_take;
  wire hand_over = next_open && window_done && record_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg         <= 1'b0;
      record_valid_reg <= 1'b0;
    end else begin
      open_reg <= next_open && !hand_over;
      if (hand_over) record_valid_reg <= 1'b1;
      else if (record_take) record_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    tag_reg     <= next_tag;
    pattern_reg <= next_pattern;
    ue_reg      <= next_ue;
  end

  always @(posedge clk) begin
    if (hand_over) begin
      record_pattern_reg <= next_pattern;
      record_bank_reg    <= next_bank;
      record_parity_reg  <= next_tag[`BRN_TAG_PARITY];
      record_ue_reg      <= next_ue;
    end
  end

  // ---- Outputs -------------------------------------------------------------

  assign tracker_open = open_reg;
  assign tracker_t0 = tag_reg[`BRN_TAG_TIME];
  assign tracker_bank = tag_reg[`BRN_TAG_BANK];
  assign record_valid = record_valid_reg;
  assign record_pattern = record_pattern_reg;
  assign record_bank = record_bank_reg;
  assign record_parity = record_parity_reg;
  assign record_ue = record_ue_reg;

  assign holds[0] = (open_reg && !tag_reg[`BRN_TAG_PARITY]) ||
      (record_valid_reg && !record_parity_reg);
  assign holds[1] = (open_reg && tag_reg[`BRN_TAG_PARITY]) ||
      (record_valid_reg && record_parity_reg);

endmodule
