// ============================================================================
// brn_coinc_result.v : shaper result delay and lane check
// ============================================================================

`include "brn_defs.vh"

module brn_coinc_result (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [               `BRN_NUM_LANES-1:0] pk_valid,
    input  wire [`BRN_NUM_LANES*`BRN_CHANNEL_W-1:0] pk_channel,
    input  wire [    `BRN_NUM_LANES*`BRN_TAG_W-1:0] pk_tag,
    input  wire [ `BRN_NUM_LANES*`BRN_HEIGHT_W-1:0] pk_height,
    input  wire [               `BRN_NUM_LANES-1:0] pk_pileup,
    input  wire [               `BRN_NUM_LANES-1:0] pk_settle,
    output wire [               `BRN_NUM_LANES-1:0] result_valid,
    output wire [   `BRN_NUM_LANES*`BRN_LANE_W-1:0] result_index,
    output wire [   `BRN_NUM_LANES*`BRN_TICK_W-1:0] result_time,
    output wire [            `BRN_NUM_LANES*20-1:0] result_high_prev,
    output wire [ `BRN_NUM_LANES*`BRN_HEIGHT_W-1:0] result_height,
    output wire [               `BRN_NUM_LANES-1:0] result_pileup,
    output wire [               `BRN_NUM_LANES-1:0] result_settle
);

  localparam NUM_LANES = `BRN_NUM_LANES;
  localparam TIME_W = `BRN_TICK_W;
  localparam TAG_W = `BRN_TAG_W;
  localparam CHANNEL_W = `BRN_CHANNEL_W;
  localparam LANE_W = `BRN_LANE_W;
  localparam HEIGHT_W = `BRN_HEIGHT_W;
  localparam HIGH_W = 20;

  // Two register stages, so a result that reaches the port one tick after its
  // trigger is matched in the tick after the trigger's member was written.

  // ---- First stage ---------------------------------------------------------

  reg  [          NUM_LANES-1:0] a_valid_reg;
  reg  [NUM_LANES*CHANNEL_W-1:0] a_channel_reg;
  reg  [   NUM_LANES*TIME_W-1:0] a_time_reg;
  reg  [ NUM_LANES*HEIGHT_W-1:0] a_height_reg;
  reg  [          NUM_LANES-1:0] a_pileup_reg;
  reg  [          NUM_LANES-1:0] a_settle_reg;
  wire [        2*NUM_LANES-1:0] unused_tag_fields;

  always @(posedge clk) begin
    if (!rst_n) a_valid_reg <= {NUM_LANES{1'b0}};
    else a_valid_reg <= pk_valid;
  end

  always @(posedge clk) begin
    a_channel_reg <= pk_channel;
    a_height_reg  <= pk_height;
    a_pileup_reg  <= pk_pileup;
    a_settle_reg  <= pk_settle;
  end

  // A result is matched on time and channel; its bank and parity are not needed
  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_tag
      always @(posedge clk) begin
        a_time_reg[lane*TIME_W+:TIME_W] <= pk_tag[lane*TAG_W+:TIME_W];
      end
      assign unused_tag_fields[2*lane+:2] = pk_tag[lane*TAG_W+TIME_W+:2];
    end
  endgenerate

  // ---- Second stage --------------------------------------------------------

  reg [         NUM_LANES-1:0] b_valid_reg;
  reg [  NUM_LANES*LANE_W-1:0] b_index_reg;
  reg [  NUM_LANES*TIME_W-1:0] b_time_reg;
  reg [  NUM_LANES*HIGH_W-1:0] b_high_prev_reg;
  reg [NUM_LANES*HEIGHT_W-1:0] b_height_reg;
  reg [         NUM_LANES-1:0] b_pileup_reg;
  reg [         NUM_LANES-1:0] b_settle_reg;

  // Lane l serves channels 4l to 4l+3; a result naming another channel is dropped
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE = lane;
      wire [CHANNEL_W-1:0] channel = a_channel_reg[lane*CHANNEL_W+:CHANNEL_W];
      wire [TIME_W-1:0] time_value = a_time_reg[lane*TIME_W+:TIME_W];

      always @(posedge clk) begin
        if (!rst_n) b_valid_reg[lane] <= 1'b0;
        else b_valid_reg[lane] <= a_valid_reg[lane] && (channel[CHANNEL_W-1:LANE_W] == LANE);
      end

      always @(posedge clk) begin
        b_index_reg[lane*LANE_W+:LANE_W]     <= channel[LANE_W-1:0];
        b_time_reg[lane*TIME_W+:TIME_W]      <= time_value;
        b_high_prev_reg[lane*HIGH_W+:HIGH_W] <= time_value[TIME_W-1:TIME_W-HIGH_W] - 1'b1;
      end
    end
  endgenerate

  always @(posedge clk) begin
    b_height_reg <= a_height_reg;
    b_pileup_reg <= a_pileup_reg;
    b_settle_reg <= a_settle_reg;
  end

  assign result_valid     = b_valid_reg;
  assign result_index     = b_index_reg;
  assign result_time      = b_time_reg;
  assign result_high_prev = b_high_prev_reg;
  assign result_height    = b_height_reg;
  assign result_pileup    = b_pileup_reg;
  assign result_settle    = b_settle_reg;

endmodule
