// ============================================================================
// brn_coinc_out.v : event and fate output selection
// ============================================================================

`include "brn_defs.vh"

module brn_coinc_out #(
    parameter NUM_SLOTS = 16
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire [                                NUM_SLOTS-1:0] slot_is_event,
    input  wire [                                NUM_SLOTS-1:0] slot_is_fate,
    input  wire [                              2*NUM_SLOTS-1:0] slot_fate_flat,
    input  wire [                     NUM_SLOTS*`BRN_TAG_W-1:0] slot_tag_flat,
    input  wire [              NUM_SLOTS*`BRN_NUM_CHANNELS-1:0] slot_member_flat,
    input  wire [                 NUM_SLOTS*`BRN_PATTERN_W-1:0] slot_pattern_flat,
    input  wire [NUM_SLOTS*`BRN_NUM_CHANNELS*`BRN_HEIGHT_W-1:0] slot_heights_flat,
    input  wire [                                NUM_SLOTS-1:0] slot_double,
    input  wire [                      NUM_SLOTS*NUM_SLOTS-1:0] older_flat,
    input  wire [                                          1:0] reload_add,
    output wire                                                 reload_room,
    output wire [                                          7:0] reload_count_flat,
    output wire                                                 m_evt_valid,
    input  wire                                                 m_evt_ready,
    output wire [                             `BRN_EVENT_W-1:0] m_evt_data,
    output wire                                                 m_fate_valid,
    input  wire                                                 m_fate_ready,
    output wire [                              `BRN_FATE_W-1:0] m_fate_data,
    output wire [                                NUM_SLOTS-1:0] slot_taken
);

  localparam TAG_W = `BRN_TAG_W;
  localparam EVENT_W = `BRN_EVENT_W;
  localparam HEIGHTS_W = `BRN_NUM_CHANNELS * `BRN_HEIGHT_W;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] ROOM_LIMIT = 4'd12;

  localparam [1:0] FATE_RELOAD = 2'd0;
  localparam [1:0] FATE_VETO = 2'd1;
  localparam [1:0] FATE_PILEUP = 2'd2;

  function [`BRN_COUNTER_IDX_W-1:0] counter_of;
    input [1:0] fate;
    begin
      case (fate)
        FATE_RELOAD: counter_of = `BRN_CNT_RELOAD;
        FATE_VETO:   counter_of = `BRN_CNT_VETO;
        FATE_PILEUP: counter_of = `BRN_CNT_PILEUP;
        default:     counter_of = `BRN_CNT_NOCOINC;
      endcase
    end
  endfunction

  // ---- Events --------------------------------------------------------------

  wire [NUM_SLOTS-1:0] evt_slot;
  wire                 evt_valid = |evt_slot;
  wire                 evt_take = evt_valid && m_evt_ready;
  wire                 evt_load = !evt_valid || evt_take;
  wire [NUM_SLOTS-1:0] evt_grant;

  brn_coinc_oldest #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_evt_oldest (
      .request   (slot_is_event & ~evt_slot),
      .older_flat(older_flat),
      .grant     (evt_grant)
  );

  // The presented slot is held one-hot until the transfer, and an event slot
  // does not change, so the data stays fixed. It is triplicated, because one
  // upset in it would free a second slot or present a slot twice.
  /* verilator lint_off UNUSEDSIGNAL */
  wire evt_slot_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH(NUM_SLOTS)
  ) u_evt_slot (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (evt_load),
      .wdata   (evt_grant),
      .q       (evt_slot),
      .mismatch(evt_slot_mismatch)
  );

  reg     [EVENT_W-1:0] evt_data;
  integer               slot;

  always @* begin
    evt_data = {EVENT_W{1'b0}};
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (evt_slot[slot]) begin
        evt_data = evt_data | {
          slot_double[slot],
          slot_heights_flat[slot*HEIGHTS_W+:HEIGHTS_W],
          slot_pattern_flat[slot*`BRN_PATTERN_W+:`BRN_PATTERN_W],
          slot_member_flat[slot*`BRN_NUM_CHANNELS+:`BRN_NUM_CHANNELS],
          slot_tag_flat[slot*TAG_W+:TAG_W]
        };
      end
    end
  end

  assign m_evt_valid = evt_valid;
  assign m_evt_data  = evt_data;

  // ---- Tracker reload fates ------------------------------------------------

  wire                   fate_valid;
  wire                   fate_tracker;
  wire [  NUM_SLOTS-1:0] fate_slot;
  wire [`BRN_FATE_W-1:0] fate_data;
  wire                   fate_take = fate_valid && m_fate_ready;
  wire                   fate_load = !fate_valid || fate_take;
  wire [            1:0] tracker_take;
  wire [            1:0] tracker_waiting;
  wire [    COUNT_W-1:0] reload_count                           [0:1];

  // The reload counts are triplicated, because one upset would add or lose
  // reload-pause fates for good.
  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_parity
      /* verilator lint_off UNUSEDSIGNAL */
      wire count_mismatch;
      /* verilator lint_on UNUSEDSIGNAL */

      assign tracker_take[parity] = fate_take && fate_tracker &&
          (fate_data[`BRN_FATE_W-1] == parity);
      assign tracker_waiting[parity] = (reload_count[parity] > {3'd0, tracker_take[parity]});

      wire [COUNT_W-1:0] count_next = reload_count[parity] + {3'd0, reload_add[parity]} -
          {3'd0, tracker_take[parity]};

      brn_tmr_reg #(
          .WIDTH(COUNT_W)
      ) u_reload_count (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (1'b1),
          .wdata   (count_next),
          .q       (reload_count[parity]),
          .mismatch(count_mismatch)
      );

      assign reload_count_flat[parity*COUNT_W+:COUNT_W] = reload_count[parity];
    end
  endgenerate

  assign reload_room = (reload_count[0] < ROOM_LIMIT) && (reload_count[1] < ROOM_LIMIT);

  // ---- Fates ---------------------------------------------------------------

  wire [NUM_SLOTS-1:0] fate_presented = fate_tracker ? {NUM_SLOTS{1'b0}} : fate_slot;
  wire [NUM_SLOTS-1:0] fate_grant;

  brn_coinc_oldest #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_fate_oldest (
      .request   (slot_is_fate & ~(fate_valid ? fate_presented : {NUM_SLOTS{1'b0}})),
      .older_flat(older_flat),
      .grant     (fate_grant)
  );

  reg       grant_parity;
  reg [1:0] grant_fate;

  always @* begin
    grant_parity = 1'b0;
    grant_fate   = 2'd0;
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (fate_grant[slot]) begin
        grant_parity = grant_parity | slot_tag_flat[slot*TAG_W+`BRN_TAG_PARITY];
        grant_fate   = grant_fate | slot_fate_flat[2*slot+:2];
      end
    end
  end

  reg [`BRN_FATE_W-1:0] fate_data_next;

  always @* begin
    if (tracker_waiting[0]) fate_data_next = {1'b0, `BRN_CNT_RELOAD};
    else if (tracker_waiting[1]) fate_data_next = {1'b1, `BRN_CNT_RELOAD};
    else fate_data_next = {grant_parity, counter_of(grant_fate)};
  end

  // The presented fate is triplicated, because one upset in it would free a
  // second slot, lose a fate or count it in another counter.
  localparam FATE_WORD_W = NUM_SLOTS + `BRN_FATE_W + 2;

  wire [FATE_WORD_W-1:0] fate_word_next = {
    (|tracker_waiting) || (|fate_grant),
    |tracker_waiting,
    (|tracker_waiting) ? {NUM_SLOTS{1'b0}} : fate_grant,
    fate_data_next
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire fate_word_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH(FATE_WORD_W)
  ) u_fate_word (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (fate_load),
      .wdata   (fate_word_next),
      .q       ({fate_valid, fate_tracker, fate_slot, fate_data}),
      .mismatch(fate_word_mismatch)
  );

  assign m_fate_valid = fate_valid;
  assign m_fate_data = fate_data;

  // ---- Slot release --------------------------------------------------------

  assign slot_taken = (evt_take ? evt_slot : {NUM_SLOTS{1'b0}}) |
      (fate_take ? fate_presented : {NUM_SLOTS{1'b0}});

endmodule
