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

  wire window_open;
  reg [`BRN_TAG_W-1:0] tag_reg;
  reg [PATTERN_W-1:0] pattern_reg;
  reg ue_reg;

  wire record_held;
  reg [PATTERN_W-1:0] record_pattern_reg;
  reg record_bank_reg;
  wire record_half;
  reg record_ue_reg;

  // The tracker after this tick's joins or opening
  wire next_open = window_open || open_now;
  wire [`BRN_TAG_W-1:0] next_tag = window_open ? tag_reg : group_tag;
  wire next_bank = next_tag[`BRN_TAG_BANK];
  wire [PATTERN_W-1:0] next_pattern = window_open ? (pattern_reg | lane_layers(
      join_lanes, group_slot
  )) : lane_layers(
      open_lanes, group_slot
  );
  wire next_ue = (window_open && ue_reg) || bank_ue[next_bank];

  // Handed to the close stage once no later trigger can fall in its window,
  // so the next overflow trigger finds the tracker free.
  wire [AGE_W-1:0] age = tau - next_tag[AGE_W-1:0];
  wire [WINDOW_W-1:0] wmax = next_bank ? wmax_flat[2*WINDOW_W-1:WINDOW_W] : wmax_flat[WINDOW_W-1:0];
  wire window_done = (age > {{(AGE_W - WINDOW_W) {1'b0}}, wmax});
  wire record_free = !record_held || record_take;
  wire hand_over = next_open && window_done && record_free;

  // The open flag, the record flag and the record parity are triplicated,
  // because one upset in them would add or lose a tracker trigger or count it
  // in the other half.
  wire control_held_next = hand_over || (record_held && !record_take);
  wire control_half_next = hand_over ? next_tag[`BRN_TAG_PARITY] : record_half;
  /* verilator lint_off UNUSEDSIGNAL */
  wire control_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH(3)
  ) u_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({next_open && !hand_over, control_held_next, control_half_next}),
      .q       ({window_open, record_held, record_half}),
      .mismatch(control_mismatch)
  );

  always @(posedge clk) begin
    tag_reg     <= next_tag;
    pattern_reg <= next_pattern;
    ue_reg      <= next_ue;
  end

  always @(posedge clk) begin
    if (hand_over) begin
      record_pattern_reg <= next_pattern;
      record_bank_reg    <= next_bank;
      record_ue_reg      <= next_ue;
    end
  end

  // ---- Outputs -------------------------------------------------------------

  assign tracker_open = window_open;
  assign tracker_t0 = tag_reg[`BRN_TAG_TIME];
  assign tracker_bank = tag_reg[`BRN_TAG_BANK];
  assign record_valid = record_held;
  assign record_pattern = record_pattern_reg;
  assign record_bank = record_bank_reg;
  assign record_parity = record_half;
  assign record_ue = record_ue_reg;

  assign holds[0] = (window_open && !tag_reg[`BRN_TAG_PARITY]) || (record_held && !record_half);
  assign holds[1] = (window_open && tag_reg[`BRN_TAG_PARITY]) || (record_held && record_half);

endmodule
