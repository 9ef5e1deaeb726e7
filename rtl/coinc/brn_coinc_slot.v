// ============================================================================
// brn_coinc_slot.v : one event assembly slot
// ============================================================================

`include "brn_defs.vh"

module brn_coinc_slot (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       alloc,
    input  wire [                 `BRN_NUM_LANES-1:0] open_lanes,
    input  wire [                 `BRN_NUM_LANES-1:0] join_lanes,
    input  wire [                    `BRN_LANE_W-1:0] group_slot,
    input  wire [                     `BRN_TAG_W-1:0] group_tag,
    input  wire [                                1:0] bank_ue,
    input  wire [                               23:0] wmax_flat,
    input  wire [                               13:0] tau,
    input  wire [                 `BRN_NUM_LANES-1:0] pk_valid,
    input  wire [     `BRN_NUM_LANES*`BRN_LANE_W-1:0] pk_index,
    input  wire [     `BRN_NUM_LANES*`BRN_TICK_W-1:0] pk_time,
    input  wire [              `BRN_NUM_LANES*20-1:0] pk_high_prev,
    input  wire [   `BRN_NUM_LANES*`BRN_HEIGHT_W-1:0] pk_height,
    input  wire [                 `BRN_NUM_LANES-1:0] pk_pileup,
    input  wire [                 `BRN_NUM_LANES-1:0] pk_settle,
    input  wire                                       close_issue,
    input  wire                                       decide,
    input  wire                                       decide_event,
    input  wire [                                1:0] decide_fate,
    input  wire                                       taken,
    output wire                                       is_free,
    output wire                                       is_open,
    output wire                                       is_event,
    output wire                                       is_fate,
    output wire                                       close_ready,
    output wire                                       missing,
    output wire [                     `BRN_TAG_W-1:0] tag,
    output wire [              `BRN_NUM_CHANNELS-1:0] member,
    output wire [                 `BRN_PATTERN_W-1:0] pattern,
    output wire                                       double_hit,
    output wire                                       pileup,
    output wire                                       settle,
    output wire                                       table_ue,
    output wire [                                1:0] fate,
    output wire [`BRN_NUM_CHANNELS*`BRN_HEIGHT_W-1:0] heights,
    output wire [                 `BRN_NUM_LANES-1:0] match_lanes,
    output wire                                       recover
);

  localparam TIME_W = `BRN_TICK_W;
  localparam NUM_LANES = `BRN_NUM_LANES;
  localparam NUM_CHANNELS = `BRN_NUM_CHANNELS;
  localparam HEIGHT_W = `BRN_HEIGHT_W;
  localparam WINDOW_W = 12;
  localparam LOW_W = 12;
  localparam HIGH_W = TIME_W - LOW_W;
  localparam AGE_W = 14;

  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_OPEN = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_LOOKUP = 3'd3;
  localparam [2:0] ST_EVENT = 3'd4;
  localparam [2:0] ST_FATE = 3'd5;

  reg  [             2:0] state_reg;
  reg  [             2:0] state_next;
  reg  [  `BRN_TAG_W-1:0] tag_reg;
  reg                     double_reg;
  reg                     pileup_reg;
  reg                     settle_reg;
  reg                     ue_reg;
  reg  [             1:0] fate_reg;

  wire [      TIME_W-1:0] t0 = tag_reg[`BRN_TAG_TIME];
  wire                    bank = tag_reg[`BRN_TAG_BANK];
  wire [      TIME_W-1:0] group_time = group_tag[`BRN_TAG_TIME];
  wire                    take_alloc = alloc && (state_reg == ST_FREE);
  wire                    assembling = (state_reg == ST_OPEN);
  wire                    accepting = (state_reg == ST_OPEN) || (state_reg == ST_WAIT);
  wire [NUM_CHANNELS-1:0] member_bits;
  wire [NUM_CHANNELS-1:0] received_bits;
  wire [NUM_CHANNELS-1:0] double_bits;
  wire [NUM_CHANNELS-1:0] result_bits;

  // ---- Window close and result time-out ------------------------------------

  // The age of the event as seen by the P1 stage, which holds the triggers
  // one tick younger than P2; it stays below 2^14 while the slot waits.
  wire [       AGE_W-1:0] age = tau - t0[AGE_W-1:0];
  wire [    WINDOW_W-1:0] wmax = bank ? wmax_flat[2*WINDOW_W-1:WINDOW_W] : wmax_flat[WINDOW_W-1:0];
  wire                    window_done = (age > {{(AGE_W - WINDOW_W) {1'b0}}, wmax});
  wire                    all_received = &(received_bits | ~member_bits);
  reg                     timed_out_reg;

  // Registered to keep the age subtract off the close arbiter's path
  always @(posedge clk) begin
    if (!rst_n) timed_out_reg <= 1'b0;
    else timed_out_reg <= (state_reg == ST_WAIT) && (age[AGE_W-1:AGE_W-2] == 2'b11);
  end

  assign close_ready = (state_reg == ST_WAIT) && (all_received || timed_out_reg);
  assign missing = !all_received;

  // ---- State ---------------------------------------------------------------

  // The decision comes in the second LOOKUP tick. A slot still in LOOKUP a tick later
  // has lost its place in the close pipeline to an upset, so it waits to be closed again.
  reg  [1:0] lookup_ticks_reg;
  wire       lookup_lost = (state_reg == ST_LOOKUP) && (lookup_ticks_reg >= 2'd2);

  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_FREE:  if (alloc) state_next = ST_OPEN;
      ST_OPEN:  if (window_done) state_next = ST_WAIT;
      ST_WAIT:  if (close_issue) state_next = ST_LOOKUP;
      ST_LOOKUP: begin
        if (decide) state_next = decide_event ? ST_EVENT : ST_FATE;
        else if (lookup_lost) state_next = ST_WAIT;
      end
      ST_EVENT: if (taken) state_next = ST_FREE;
      ST_FATE:  if (taken) state_next = ST_FREE;
      default:  state_next = ST_FREE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_FREE;
      lookup_ticks_reg <= 2'd0;
    end else begin
      state_reg        <= state_next;
      lookup_ticks_reg <= (state_reg == ST_LOOKUP) ? lookup_ticks_reg + 2'd1 : 2'd0;
    end
  end

  assign recover = (state_reg > ST_FATE) || (lookup_lost && !decide);

  // ---- Event fields --------------------------------------------------------

  always @(posedge clk) begin
    if (take_alloc) begin
      tag_reg    <= group_tag;
      double_reg <= 1'b0;
      pileup_reg <= 1'b0;
      settle_reg <= 1'b0;
      ue_reg     <= bank_ue[group_tag[`BRN_TAG_BANK]];
    end else begin
      if (assembling) begin
        double_reg <= double_reg || (|double_bits);
        ue_reg     <= ue_reg || bank_ue[bank];
      end
      pileup_reg <= pileup_reg || (|(match_lanes & pk_pileup));
      settle_reg <= settle_reg || (|(match_lanes & pk_settle));
    end
  end

  always @(posedge clk) begin
    if (decide && (state_reg == ST_LOOKUP)) fate_reg <= decide_fate;
  end

  // ---- Members -------------------------------------------------------------

  wire [NUM_LANES-1:0] high_match;
  wire [NUM_LANES-1:0] high_prev_match;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      assign high_match[lane] = (pk_time[lane*TIME_W+LOW_W+:HIGH_W] == t0[TIME_W-1:LOW_W]);
      assign high_prev_match[lane] = (pk_high_prev[lane*HIGH_W+:HIGH_W] == t0[TIME_W-1:LOW_W]);
      assign match_lanes[lane] = |result_bits[4*lane+:4];
    end
  endgenerate

  // A member keeps the time of its first trigger as the low 12 bits and a
  // carry into the high part of t0; the window is under 2^12 ticks.
  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      localparam integer LANE = channel / 4;
      localparam integer CHANNEL_INDEX = channel % 4;
      localparam [`BRN_LANE_W-1:0] INDEX = CHANNEL_INDEX[`BRN_LANE_W-1:0];

      reg member_reg;
      reg received_reg;
      reg [LOW_W-1:0] time_low_reg;
      reg carry_reg;
      reg [HEIGHT_W-1:0] height_reg;

      wire opens = open_lanes[LANE] && (group_slot == INDEX);
      wire joins = join_lanes[LANE] && (group_slot == INDEX) && assembling;
      wire time_match = (time_low_reg == pk_time[LANE*TIME_W+:LOW_W]) &&
          (carry_reg ? high_prev_match[LANE] : high_match[LANE]);

      assign result_bits[channel] = accepting && pk_valid[LANE] &&
          (pk_index[LANE*`BRN_LANE_W+:`BRN_LANE_W] == INDEX) && member_reg && !received_reg &&
          time_match;
      assign double_bits[channel] = joins && member_reg;

      always @(posedge clk) begin
        if (take_alloc) begin
          member_reg   <= opens;
          received_reg <= 1'b0;
          time_low_reg <= group_time[LOW_W-1:0];
          carry_reg    <= 1'b0;
        end else if (joins && !member_reg) begin
          member_reg   <= 1'b1;
          received_reg <= 1'b0;
          time_low_reg <= group_time[LOW_W-1:0];
          carry_reg    <= group_time[LOW_W] ^ t0[LOW_W];
        end else if (result_bits[channel]) begin
          received_reg <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (result_bits[channel]) height_reg <= pk_height[LANE*HEIGHT_W+:HEIGHT_W];
      end

      assign member_bits[channel] = member_reg;
      assign received_bits[channel] = received_reg;
      assign heights[channel*HEIGHT_W+:HEIGHT_W] = member_reg ? height_reg : {HEIGHT_W{1'b0}};
    end
  endgenerate

  // ---- Outputs -------------------------------------------------------------

  assign is_free = (state_reg == ST_FREE);
  assign is_open = (state_reg == ST_OPEN);
  assign is_event = (state_reg == ST_EVENT);
  assign is_fate = (state_reg == ST_FATE);
  assign tag = tag_reg;
  assign member = member_bits;
  assign pattern = {
    member_bits[15],
    member_bits[14],
    member_bits[13],
    member_bits[12],
    |member_bits[11:6],
    |member_bits[5:0]
  };
  assign double_hit = double_reg;
  assign pileup = pileup_reg;
  assign settle = settle_reg;
  assign table_ue = ue_reg;
  assign fate = fate_reg;

endmodule
