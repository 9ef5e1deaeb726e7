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
  wire [`BRN_TAG_W-1:0] tracker_tag;
  wire [PATTERN_W-1:0] tracker_pattern;
  wire tracker_ue;

  wire record_held;
  wire record_half;

  // The tracker after this tick's joins or opening
  wire next_open = window_open || open_now;
  wire [`BRN_TAG_W-1:0] next_tag = window_open ? tracker_tag : group_tag;
  wire next_bank = next_tag[`BRN_TAG_BANK];
  wire [PATTERN_W-1:0] next_pattern = window_open ? (tracker_pattern | lane_layers(
      join_lanes, group_slot
  )) : lane_layers(
      open_lanes, group_slot
  );
  wire next_ue = (window_open && tracker_ue) || bank_ue[next_bank];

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

  // The tag, pattern and record fields are triplicated as well. One upset in the
  // tag would move the window close or the half, and one in a pattern or the
  // record bank would pick another rule, so each could add or lose a trigger.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fields_mismatch;
  wire record_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH(`BRN_TAG_W + PATTERN_W + 1)
  ) u_fields (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({next_tag, next_pattern, next_ue}),
      .q       ({tracker_tag, tracker_pattern, tracker_ue}),
      .mismatch(fields_mismatch)
  );

  brn_tmr_reg #(
      .WIDTH(PATTERN_W + 2)
  ) u_record (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (hand_over),
      .wdata   ({next_pattern, next_bank, next_ue}),
      .q       ({record_pattern, record_bank, record_ue}),
      .mismatch(record_mismatch)
  );

  // ---- Outputs -------------------------------------------------------------

  assign tracker_open = window_open;
  assign tracker_t0 = tracker_tag[`BRN_TAG_TIME];
  assign tracker_bank = tracker_tag[`BRN_TAG_BANK];
  assign record_valid = record_held;
  assign record_parity = record_half;

  assign holds[0] = (window_open && !tracker_tag[`BRN_TAG_PARITY]) || (record_held && !record_half);
  assign holds[1] = (window_open && tracker_tag[`BRN_TAG_PARITY]) || (record_held && record_half);

endmodule
