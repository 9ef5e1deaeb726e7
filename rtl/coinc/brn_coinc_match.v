// ============================================================================
// brn_coinc_match.v : trigger input registers and window compare
// ============================================================================

`include "brn_defs.vh"

module brn_coinc_match #(
    parameter INGRESS_LATENCY = 4,
    parameter NUM_SLOTS       = 16
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [             `BRN_TICK_W-1:0] local_tick,
    input  wire [          `BRN_NUM_LANES-1:0] trig_valid,
    input  wire [             `BRN_LANE_W-1:0] trig_slot,
    input  wire [              `BRN_TAG_W-1:0] trig_tag,
    input  wire [    2*`BRN_NUM_LAYERS*12-1:0] window_flat,
    input  wire [               NUM_SLOTS-1:0] slot_open,
    input  wire [   NUM_SLOTS*`BRN_TICK_W-1:0] slot_t0_flat,
    input  wire [               NUM_SLOTS-1:0] slot_bank,
    input  wire                                tracker_open,
    input  wire [             `BRN_TICK_W-1:0] tracker_t0,
    input  wire                                tracker_bank,
    output wire [             `BRN_TICK_W-1:0] tau,
    output wire [          `BRN_NUM_LANES-1:0] p2_valid,
    output wire [             `BRN_LANE_W-1:0] p2_slot,
    output wire [              `BRN_TAG_W-1:0] p2_tag,
    output wire [NUM_SLOTS*`BRN_NUM_LANES-1:0] p2_hit_flat,
    output wire [          `BRN_NUM_LANES-1:0] p2_tracker_hit,
    output wire [          `BRN_NUM_LANES-1:0] p2_bypass_hit
);

  localparam TIME_W = `BRN_TICK_W;
  localparam NUM_LANES = `BRN_NUM_LANES;
  localparam WINDOW_W = 12;
  localparam HIGH_W = TIME_W - WINDOW_W;
  localparam [TIME_W-1:0] P1_OFFSET = INGRESS_LATENCY;

  // ---- Input registers (P1) ------------------------------------------------

  reg [NUM_LANES-1:0] p1_valid_reg;
  reg [`BRN_LANE_W-1:0] p1_slot_reg;
  reg [`BRN_TAG_W-1:0] p1_tag_reg;
  reg [TIME_W-1:0] tau_reg;

  always @(posedge clk) begin
    if (!rst_n) p1_valid_reg <= {NUM_LANES{1'b0}};
    else p1_valid_reg <= trig_valid;
  end

  // tau is the trigger time that the P1 stage holds, by the fixed ingress latency
  always @(posedge clk) begin
    p1_slot_reg <= trig_slot;
    p1_tag_reg  <= trig_tag;
    tau_reg     <= local_tick - P1_OFFSET;
  end

  assign tau = tau_reg;

  wire [TIME_W-1:0] p1_time = p1_tag_reg[`BRN_TAG_TIME];

  // ---- Windows of the lanes' layers ----------------------------------------

  function [2:0] layer_of;
    input [`BRN_CHANNEL_W-1:0] channel;
    begin
      if (channel < 4'd6) layer_of = `BRN_LAYER_F1;
      else if (channel < 4'd12) layer_of = `BRN_LAYER_F2;
      else if (channel == 4'd12) layer_of = `BRN_LAYER_B1;
      else if (channel == 4'd13) layer_of = `BRN_LAYER_B2;
      else if (channel == 4'd14) layer_of = `BRN_LAYER_AC1;
      else layer_of = `BRN_LAYER_AC2;
    end
  endfunction

  function [WINDOW_W-1:0] window_of;
    input [2*`BRN_NUM_LAYERS*WINDOW_W-1:0] windows;
    input bank;
    input [2:0] layer;
    reg [`BRN_NUM_LAYERS*WINDOW_W-1:0] bank_windows;
    begin
      bank_windows = bank ? windows[2*`BRN_NUM_LAYERS*WINDOW_W-1:`BRN_NUM_LAYERS*WINDOW_W]
                          : windows[`BRN_NUM_LAYERS*WINDOW_W-1:0];
      case (layer)
        3'd0:    window_of = bank_windows[0*WINDOW_W+:WINDOW_W];
        3'd1:    window_of = bank_windows[1*WINDOW_W+:WINDOW_W];
        3'd2:    window_of = bank_windows[2*WINDOW_W+:WINDOW_W];
        3'd3:    window_of = bank_windows[3*WINDOW_W+:WINDOW_W];
        3'd4:    window_of = bank_windows[4*WINDOW_W+:WINDOW_W];
        default: window_of = bank_windows[5*WINDOW_W+:WINDOW_W];
      endcase
    end
  endfunction

  // ---- P2 registers --------------------------------------------------------

  reg [NUM_LANES-1:0] p2_valid_reg;
  reg [`BRN_LANE_W-1:0] p2_slot_reg;
  reg [`BRN_TAG_W-1:0] p2_tag_reg;
  reg [NUM_SLOTS*NUM_LANES-1:0] p2_hit_reg;
  reg [NUM_LANES-1:0] p2_tracker_hit_reg;
  reg [NUM_LANES-1:0] p2_bypass_hit_reg;

  wire [TIME_W-1:0] p2_time = p2_tag_reg[`BRN_TAG_TIME];
  wire p2_bank = p2_tag_reg[`BRN_TAG_BANK];

  // ---- Compare -------------------------------------------------------------

  // A time lies within a window when (later - earlier) mod 2^32 <= window. The
  // difference is split so that no 32-bit subtract feeds the compare: the low
  // 12 bits are subtracted, and the high bits of the difference are zero when
  // the high bits of the later time equal those of the earlier one plus the
  // borrow of the low part.
  function near_of;
    input [TIME_W-1:0] later;
    input [TIME_W-1:0] earlier;
    reg borrow;
    reg [HIGH_W-1:0] earlier_next;
    begin
      borrow = (later[WINDOW_W-1:0] < earlier[WINDOW_W-1:0]);
      earlier_next = earlier[TIME_W-1:WINDOW_W] + 1'b1;
      near_of      = borrow ? (later[TIME_W-1:WINDOW_W] == earlier_next) :
          (later[TIME_W-1:WINDOW_W] == earlier[TIME_W-1:WINDOW_W]);
    end
  endfunction

  wire [NUM_SLOTS*NUM_LANES-1:0] hit;
  wire [NUM_LANES-1:0] tracker_hit;
  wire [NUM_LANES-1:0] bypass_hit;
  wire [NUM_SLOTS-1:0] slot_near;
  wire [NUM_SLOTS*WINDOW_W-1:0] slot_age_flat;

  wire [WINDOW_W-1:0] tracker_age = p1_time[WINDOW_W-1:0] - tracker_t0[WINDOW_W-1:0];
  wire [WINDOW_W-1:0] bypass_age = p1_time[WINDOW_W-1:0] - p2_time[WINDOW_W-1:0];
  wire tracker_near = near_of(p1_time, tracker_t0);
  wire bypass_near = near_of(p1_time, p2_time);

  // One tag serves the whole tick, so the time difference is formed once per slot
  genvar lane;
  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_age
      wire [TIME_W-1:0] t0 = slot_t0_flat[slot*TIME_W+:TIME_W];
      assign slot_age_flat[slot*WINDOW_W+:WINDOW_W] = p1_time[WINDOW_W-1:0] - t0[WINDOW_W-1:0];
      assign slot_near[slot] = near_of(p1_time, t0);
    end
  endgenerate

  // Each slot's difference is compared against the window of each lane's layer
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      localparam [`BRN_LANE_W-1:0] LANE = lane;
      wire [2:0] layer = layer_of({LANE, p1_slot_reg});
      wire [WINDOW_W-1:0] window_bank0 = window_of(window_flat, 1'b0, layer);
      wire [WINDOW_W-1:0] window_bank1 = window_of(window_flat, 1'b1, layer);

      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
        wire [WINDOW_W-1:0] window = slot_bank[slot] ? window_bank1 : window_bank0;
        assign hit[lane*NUM_SLOTS+slot] = p1_valid_reg[lane] && slot_open[slot] &&
            slot_near[slot] && (slot_age_flat[slot*WINDOW_W+:WINDOW_W] <= window);
      end

      assign tracker_hit[lane] = p1_valid_reg[lane] && tracker_open && tracker_near &&
          (tracker_age <= (tracker_bank ? window_bank1 : window_bank0));

      // Against the event that P2 may open in this tick, resolved in P2
      assign bypass_hit[lane] = p1_valid_reg[lane] && bypass_near &&
          (bypass_age <= (p2_bank ? window_bank1 : window_bank0));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) p2_valid_reg <= {NUM_LANES{1'b0}};
    else p2_valid_reg <= p1_valid_reg;
  end

  always @(posedge clk) begin
    p2_slot_reg        <= p1_slot_reg;
    p2_tag_reg         <= p1_tag_reg;
    p2_hit_reg         <= hit;
    p2_tracker_hit_reg <= tracker_hit;
    p2_bypass_hit_reg  <= bypass_hit;
  end

  assign p2_valid       = p2_valid_reg;
  assign p2_slot        = p2_slot_reg;
  assign p2_tag         = p2_tag_reg;
  assign p2_hit_flat    = p2_hit_reg;
  assign p2_tracker_hit = p2_tracker_hit_reg;
  assign p2_bypass_hit  = p2_bypass_hit_reg;

endmodule
