// ============================================================================
// brn_coinc_close.v : rule lookup and fate decision, one close a tick
// ============================================================================

`include "brn_defs.vh"

module brn_coinc_close #(
    parameter NUM_SLOTS = 16
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [               NUM_SLOTS-1:0] slot_ready,
    input  wire [NUM_SLOTS*`BRN_PATTERN_W-1:0] slot_pattern_flat,
    input  wire [               NUM_SLOTS-1:0] slot_bank,
    input  wire [               NUM_SLOTS-1:0] slot_parity,
    input  wire [               NUM_SLOTS-1:0] slot_settle,
    input  wire [               NUM_SLOTS-1:0] slot_pileup,
    input  wire [               NUM_SLOTS-1:0] slot_ue,
    input  wire [               NUM_SLOTS-1:0] slot_missing,
    input  wire [     NUM_SLOTS*NUM_SLOTS-1:0] older_flat,
    input  wire                                record_valid,
    input  wire [          `BRN_PATTERN_W-1:0] record_pattern,
    input  wire                                record_bank,
    input  wire                                record_parity,
    input  wire                                record_ue,
    output wire                                record_take,
    input  wire                                reload_room,
    input  wire [                         1:0] bank_usable,
    input  wire                                rule_ready,
    output wire                                rule_rd_en,
    output wire [                         2:0] rule_rd_addr,
    input  wire                                rule_rsp_valid,
    input  wire [                        31:0] rule_rsp_data,
    input  wire                                rule_rsp_ue,
    output wire [               NUM_SLOTS-1:0] close_issue,
    output wire [               NUM_SLOTS-1:0] decide,
    output wire                                decide_event,
    output wire [                         1:0] decide_fate,
    output wire [                         1:0] reload_add,
    output wire                                created_valid,
    output wire                                created_parity,
    output wire                                created_deadtime,
    output wire                                rule_ue_event,
    output wire [                         1:0] holds
);

  localparam PATTERN_W = `BRN_PATTERN_W;

  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam CONTROL_W = SLOT_W + 3;
  localparam CONTROL_PARITY = SLOT_W;
  localparam CONTROL_TRACKER = SLOT_W + 1;
  localparam CONTROL_VALID = SLOT_W + 2;

  localparam [1:0] FATE_RELOAD = 2'd0;
  localparam [1:0] FATE_VETO = 2'd1;
  localparam [1:0] FATE_PILEUP = 2'd2;
  localparam [1:0] FATE_NOCOINC = 2'd3;

  // ---- Issue (C0) ----------------------------------------------------------

  wire [NUM_SLOTS-1:0] oldest_ready;

  brn_coinc_oldest #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_oldest (
      .request   (slot_ready),
      .older_flat(older_flat),
      .grant     (oldest_ready)
  );

  // The tracker record goes first, so the tracker is free again at once
  wire issue_tracker = rule_ready && record_valid && reload_room;
  wire issue_slot = rule_ready && !issue_tracker && (|slot_ready);

  assign record_take = issue_tracker;
  assign close_issue = issue_slot ? oldest_ready : {NUM_SLOTS{1'b0}};

  reg     [PATTERN_W-1:0] pick_pattern;
  reg                     pick_bank;
  reg                     pick_parity;
  reg                     pick_settle;
  reg                     pick_pileup;
  reg                     pick_ue;
  reg                     pick_missing;
  integer                 slot;

  always @* begin
    pick_pattern = {PATTERN_W{1'b0}};
    pick_bank    = 1'b0;
    pick_parity  = 1'b0;
    pick_settle  = 1'b0;
    pick_pileup  = 1'b0;
    pick_ue      = 1'b0;
    pick_missing = 1'b0;
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (oldest_ready[slot]) begin
        pick_pattern = pick_pattern | slot_pattern_flat[slot*PATTERN_W+:PATTERN_W];
        pick_bank    = pick_bank | slot_bank[slot];
        pick_parity  = pick_parity | slot_parity[slot];
        pick_settle  = pick_settle | slot_settle[slot];
        pick_pileup  = pick_pileup | slot_pileup[slot];
        pick_ue      = pick_ue | slot_ue[slot];
        pick_missing = pick_missing | slot_missing[slot];
      end
    end
    if (issue_tracker) begin
      pick_pattern = record_pattern;
      pick_bank    = record_bank;
      pick_parity  = record_parity;
      pick_settle  = 1'b0;
      pick_pileup  = 1'b0;
      pick_ue      = record_ue;
      pick_missing = 1'b0;
    end
  end

  // Pattern p sits in word p/16 of its bank
  assign rule_rd_en   = issue_tracker || issue_slot;
  assign rule_rd_addr = {pick_bank, pick_pattern[PATTERN_W-1:4]};

  // Slot number of the granted slot
  reg     [SLOT_W-1:0] pick_slot;
  integer              number;

  always @* begin
    pick_slot = {SLOT_W{1'b0}};
    for (number = 0; number < NUM_SLOTS; number = number + 1)
    if (oldest_ready[number]) pick_slot = pick_slot | number[SLOT_W-1:0];
  end

  // ---- Lookup (C1, C2) -----------------------------------------------------

  // An upset in the stage valid, tracker flag or slot number would decide the wrong
  // slot or none, and the lost slot would be closed and counted again. These fields
  // are triplicated and voted. The parity is voted too, because it picks the half.
  wire [CONTROL_W-1:0] c0_control = {rule_rd_en, issue_tracker, pick_parity, pick_slot};
  wire [CONTROL_W-1:0] c1_control;
  wire [CONTROL_W-1:0] c2_control;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 c1_control_mismatch;
  wire                 c2_control_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH(CONTROL_W)
  ) u_c1_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (c0_control),
      .q       (c1_control),
      .mismatch(c1_control_mismatch)
  );

  brn_tmr_reg #(
      .WIDTH(CONTROL_W)
  ) u_c2_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (c1_control),
      .q       (c2_control),
      .mismatch(c2_control_mismatch)
  );

  wire              c1_valid = c1_control[CONTROL_VALID];
  wire              c1_tracker = c1_control[CONTROL_TRACKER];
  wire              c1_parity = c1_control[CONTROL_PARITY];
  // verilator lint_off UNUSEDSIGNAL
  wire [SLOT_W-1:0] c1_slot = c1_control[SLOT_W-1:0];  // read by the conservation proof only
  // verilator lint_on UNUSEDSIGNAL
  wire              c2_valid = c2_control[CONTROL_VALID];
  wire              c2_tracker = c2_control[CONTROL_TRACKER];
  wire              c2_parity = c2_control[CONTROL_PARITY];
  wire [SLOT_W-1:0] c2_slot = c2_control[SLOT_W-1:0];

  wire [       3:0] c1_index;
  reg               c1_bank_reg;
  reg               c1_settle_reg;
  reg               c1_pileup_reg;
  reg               c1_ue_reg;
  reg               c1_missing_reg;

  wire [       3:0] c2_index;
  reg               c2_bank_reg;
  reg               c2_settle_reg;
  reg               c2_pileup_reg;
  reg               c2_ue_reg;
  reg               c2_missing_reg;

  // The rule index is voted as well, because for a tracker record it decides whether
  // a trigger is created at all. The other fields only change the fate of one trigger.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              c1_index_mismatch;
  wire              c2_index_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH(4)
  ) u_c1_index (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (pick_pattern[3:0]),
      .q       (c1_index),
      .mismatch(c1_index_mismatch)
  );

  brn_tmr_reg #(
      .WIDTH(4)
  ) u_c2_index (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (c1_index),
      .q       (c2_index),
      .mismatch(c2_index_mismatch)
  );

  always @(posedge clk) begin
    c1_bank_reg    <= pick_bank;
    c1_settle_reg  <= pick_settle;
    c1_pileup_reg  <= pick_pileup;
    c1_ue_reg      <= pick_ue;
    c1_missing_reg <= pick_missing;
    c2_bank_reg    <= c1_bank_reg;
    c2_settle_reg  <= c1_settle_reg;
    c2_pileup_reg  <= c1_pileup_reg;
    c2_ue_reg      <= c1_ue_reg;
    c2_missing_reg <= c1_missing_reg;
  end

  // ---- Decision (C2) -------------------------------------------------------

  wire [`BRN_RULE_W-1:0] rule = rule_rsp_data[{c2_index, 1'b0}+:`BRN_RULE_W];
  wire rule_bad = !rule_rsp_valid || rule_rsp_ue;
  wire action = (rule == `BRN_RULE_CLASSIFY) || (rule == `BRN_RULE_VETO);

  // A bad table word leaves the pattern or the rule unknown, so the event
  // still makes a trigger and it ends as reload pause.
  wire create = c2_valid && (rule_bad || action);
  wire reload = rule_bad || c2_ue_reg || !bank_usable[c2_bank_reg] || c2_settle_reg ||
      c2_missing_reg;
  wire slot_decide = c2_valid && !c2_tracker;
  wire tracker_reload = c2_valid && c2_tracker && create && reload;

  reg [1:0] fate_pick;
  reg event_pick;

  always @* begin
    event_pick = 1'b0;
    if (!create) fate_pick = FATE_NOCOINC;
    else if (reload) fate_pick = FATE_RELOAD;
    else if (rule == `BRN_RULE_VETO) fate_pick = FATE_VETO;
    else if (c2_pileup_reg) fate_pick = FATE_PILEUP;
    else begin
      fate_pick  = FATE_RELOAD;
      event_pick = 1'b1;
    end
  end

  genvar decide_slot;
  generate
    for (decide_slot = 0; decide_slot < NUM_SLOTS; decide_slot = decide_slot + 1) begin : g_decide
      localparam [SLOT_W-1:0] NUMBER = decide_slot;
      assign decide[decide_slot] = slot_decide && (c2_slot == NUMBER);
    end
  endgenerate

  assign decide_event  = event_pick;
  assign decide_fate   = fate_pick;
  assign reload_add[0] = tracker_reload && !c2_parity;
  assign reload_add[1] = tracker_reload && c2_parity;
  assign rule_ue_event = c2_valid && rule_bad;

  // ---- Created trigger -----------------------------------------------------

  // Triplicated, so one upset neither adds nor loses a created trigger
  /* verilator lint_off UNUSEDSIGNAL */
  wire created_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH(3)
  ) u_created (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({create, c2_parity, c2_tracker && !reload}),
      .q       ({created_valid, created_parity, created_deadtime}),
      .mismatch(created_mismatch)
  );

  // Tracker records in flight, and a created pulse not yet seen by the histogram
  assign holds[0] = (c1_valid && c1_tracker && !c1_parity) ||
      (c2_valid && c2_tracker && !c2_parity) || (created_valid && !created_parity);
  assign holds[1] = (c1_valid && c1_tracker && c1_parity) ||
      (c2_valid && c2_tracker && c2_parity) || (created_valid && created_parity);

endmodule
