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

  reg  [NUM_SLOTS-1:0] evt_slot_reg;
  wire                 evt_valid = |evt_slot_reg;
  wire                 evt_take = evt_valid && m_evt_ready;
  wire                 evt_load = !evt_valid || evt_take;
  wire [NUM_SLOTS-1:0] evt_grant;

  brn_coinc_oldest #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_evt_oldest (
      .request   (slot_is_event & ~evt_slot_reg),
      .older_flat(older_flat),
      .grant     (evt_grant)
  );

  // The presented slot is held one-hot until the transfer, and an event slot
  // does not change, so the data stays fixed.
  always @(posedge clk) begin
    if (!rst_n) evt_slot_reg <= {NUM_SLOTS{1'b0}};
    else if (evt_load) evt_slot_reg <= evt_grant;
  end

  reg     [EVENT_W-1:0] evt_data;
  integer               slot;

  always @* begin
    evt_data = {EVENT_W{1'b0}};
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (evt_slot_reg[slot]) begin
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

  reg  [    COUNT_W-1:0] reload_count_reg                           [0:1];
  reg                    fate_valid_reg;
  reg                    fate_tracker_reg;
  reg  [  NUM_SLOTS-1:0] fate_slot_reg;
  reg  [`BRN_FATE_W-1:0] fate_data_reg;
  wire                   fate_take = fate_valid_reg && m_fate_ready;
  wire                   fate_load = !fate_valid_reg || fate_take;
  wire [            1:0] tracker_take;
  wire [            1:0] tracker_waiting;

  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_parity
      assign tracker_take[parity] = fate_take && fate_tracker_reg &&
          (fate_data_reg[`BRN_FATE_W-1] == parity);
      assign tracker_waiting[parity] = (reload_count_reg[parity] > {3'd0, tracker_take[parity]});

      always @(posedge clk) begin
        if (!rst_n) reload_count_reg[parity] <= {COUNT_W{1'b0}};
        else
          reload_count_reg[parity] <= reload_count_reg[parity] + {3'd0, reload_add[parity]} -
              {3'd0, tracker_take[parity]};
      end

      assign reload_count_flat[parity*COUNT_W+:COUNT_W] = reload_count_reg[parity];
    end
  endgenerate

  assign reload_room = (reload_count_reg[0] < ROOM_LIMIT) && (reload_count_reg[1] < ROOM_LIMIT);

  // ---- Fates ---------------------------------------------------------------

  wire [NUM_SLOTS-1:0] fate_presented = fate_tracker_reg ? {NUM_SLOTS{1'b0}} : fate_slot_reg;
  wire [NUM_SLOTS-1:0] fate_grant;

  brn_coinc_oldest #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_fate_oldest (
      .request   (slot_is_fate & ~(fate_valid_reg ? fate_presented : {NUM_SLOTS{1'b0}})),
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

  always @(posedge clk) begin
    if (!rst_n) begin
      fate_valid_reg   <= 1'b0;
      fate_tracker_reg <= 1'b0;
      fate_slot_reg    <= {NUM_SLOTS{1'b0}};
    end else if (fate_load) begin
      fate_valid_reg   <= (|tracker_waiting) || (|fate_grant);
      fate_tracker_reg <= |tracker_waiting;
      fate_slot_reg    <= (|tracker_waiting) ? {NUM_SLOTS{1'b0}} : fate_grant;
    end
  end

  always @(posedge clk) begin
    if (fate_load) begin
      if (tracker_waiting[0]) fate_data_reg <= {1'b0, `BRN_CNT_RELOAD};
      else if (tracker_waiting[1]) fate_data_reg <= {1'b1, `BRN_CNT_RELOAD};
      else fate_data_reg <= {grant_parity, counter_of(grant_fate)};
    end
  end

  assign m_fate_valid = fate_valid_reg;
  assign m_fate_data = fate_data_reg;

  // ---- Slot release --------------------------------------------------------

  assign slot_taken = (evt_take ? evt_slot_reg : {NUM_SLOTS{1'b0}}) |
      (fate_take ? fate_presented : {NUM_SLOTS{1'b0}});

endmodule
