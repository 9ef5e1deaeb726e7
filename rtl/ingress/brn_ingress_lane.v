// ============================================================================
// brn_ingress_lane.v : baseline and trigger state of one stream
// ============================================================================

`include "brn_defs.vh"

module brn_ingress_lane (
    input  wire                     clk,
    input  wire                     rst_n,
    // Sample with its parameters
    input  wire                     in_valid,
    input  wire [  `BRN_LANE_W-1:0] in_slot,
    input  wire [`BRN_SAMPLE_W-1:0] in_sample,
    input  wire                     in_enabled,
    input  wire                     in_processing,
    input  wire                     in_param_valid,
    input  wire                     in_param_ue,
    input  wire [`BRN_SAMPLE_W-1:0] in_thresh,
    input  wire [`BRN_SAMPLE_W-1:0] in_rearm,
    input  wire [              3:0] in_shift,
    input  wire [              2:0] in_gap_index,
    input  wire [             15:0] in_hold,
    // Registered results
    output wire [  `BRN_SAMPLE_W:0] out_value,
    output wire                     out_trigger
);

  localparam SAMPLE_W = `BRN_SAMPLE_W;
  localparam VALUE_W = SAMPLE_W + 1;
  localparam BASE_W = SAMPLE_W + 8;
  localparam DEPTH = 8;
  localparam HISTORY_W = DEPTH * SAMPLE_W;
  localparam CHANNELS = 4;
  localparam HOLD_W = 16;

  // ---- Channel state -----------------------------------------------------------

  reg  [HISTORY_W-1:0] history_reg                            [0:CHANNELS-1];
  reg  [   BASE_W-1:0] baseline_reg                           [0:CHANNELS-1];
  reg  [   HOLD_W-1:0] hold_reg                               [0:CHANNELS-1];
  reg  [ CHANNELS-1:0] armed_reg;
  reg  [ CHANNELS-1:0] fresh_reg;
  reg  [ CHANNELS-1:0] was_enabled_reg;

  reg  [HISTORY_W-1:0] history_next;
  reg  [   BASE_W-1:0] baseline_next;
  reg  [   HOLD_W-1:0] hold_next;
  reg                  armed_next;
  reg  [ SAMPLE_W-1:0] older;
  reg                  trigger;

  wire [HISTORY_W-1:0] history = history_reg[in_slot];
  wire [   BASE_W-1:0] baseline = baseline_reg[in_slot];
  wire [   HOLD_W-1:0] hold = hold_reg[in_slot];
  wire                 armed = armed_reg[in_slot];
  wire                 fresh = fresh_reg[in_slot];
  wire                 was_enabled = was_enabled_reg[in_slot];

  // ---- Difference and baseline arithmetic --------------------------------------

  always @* begin
    case (in_gap_index)
      3'd0:    older = history[0*SAMPLE_W+:SAMPLE_W];
      3'd1:    older = history[1*SAMPLE_W+:SAMPLE_W];
      3'd2:    older = history[2*SAMPLE_W+:SAMPLE_W];
      3'd3:    older = history[3*SAMPLE_W+:SAMPLE_W];
      3'd4:    older = history[4*SAMPLE_W+:SAMPLE_W];
      3'd5:    older = history[5*SAMPLE_W+:SAMPLE_W];
      3'd6:    older = history[6*SAMPLE_W+:SAMPLE_W];
      default: older = history[7*SAMPLE_W+:SAMPLE_W];
    endcase
  end

  wire signed [VALUE_W-1:0] difference = $signed({1'b0, in_sample}) - $signed({1'b0, older});
  wire above_thresh = (difference >= $signed({1'b0, in_thresh}));
  wire below_rearm = (difference < $signed({1'b0, in_rearm}));

  wire [BASE_W-1:0] target = {in_sample, 8'd0};
  wire signed [BASE_W:0] error = $signed({1'b0, target}) - $signed({1'b0, baseline});
  wire signed [BASE_W:0] step = error >>> in_shift;

  // The update lands between the old baseline and the target, so bit 22 is never set
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [BASE_W:0] tracked = $signed({1'b0, baseline}) + step;
  /* verilator lint_on UNUSEDSIGNAL */

  // v uses the baseline from before this sample's update
  wire signed [VALUE_W-1:0] value = $signed(
      {1'b0, in_sample}
  ) - $signed(
      {1'b0, baseline[BASE_W-1:8]}
  );

  // ---- Trigger and hold rules ------------------------------------------------

  wire allowed = in_enabled && in_processing && in_param_valid;
  wire seed = fresh || (in_enabled && !was_enabled);
  wire track = armed && (hold == {HOLD_W{1'b0}});

  always @* begin
    history_next  = {history[HISTORY_W-SAMPLE_W-1:0], in_sample};
    baseline_next = baseline;
    hold_next     = hold;
    armed_next    = armed;
    trigger       = 1'b0;

    if (seed) baseline_next = target;
    else if (track) baseline_next = tracked[BASE_W-1:0];

    if (!allowed) begin
      armed_next = 1'b1;
      if (hold != {HOLD_W{1'b0}}) hold_next = hold - 1'b1;
    end else if (armed && above_thresh) begin
      trigger    = 1'b1;
      armed_next = 1'b0;
    end else if (!armed && below_rearm) begin
      armed_next = 1'b1;
      hold_next  = in_hold;
    end else if (hold != {HOLD_W{1'b0}}) begin
      hold_next = hold - 1'b1;
    end
  end

  // ---- State update ----------------------------------------------------------

  // An uncorrectable parameter word freezes the channel, only the history moves on
  wire update = in_valid && !in_param_ue;

  integer channel;
  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg       <= {CHANNELS{1'b1}};
      fresh_reg       <= {CHANNELS{1'b1}};
      was_enabled_reg <= {CHANNELS{1'b0}};
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        history_reg[channel]  <= {HISTORY_W{1'b0}};
        baseline_reg[channel] <= {BASE_W{1'b0}};
        hold_reg[channel]     <= {HOLD_W{1'b0}};
      end
    end else begin
      if (in_valid) history_reg[in_slot] <= history_next;
      if (update) begin
        baseline_reg[in_slot]    <= baseline_next;
        hold_reg[in_slot]        <= hold_next;
        armed_reg[in_slot]       <= armed_next;
        fresh_reg[in_slot]       <= 1'b0;
        was_enabled_reg[in_slot] <= in_enabled;
      end
    end
  end

  // ---- Outputs ---------------------------------------------------------------

  reg [VALUE_W-1:0] value_reg;
  reg               trigger_reg;

  always @(posedge clk) begin
    if (!rst_n) trigger_reg <= 1'b0;
    else trigger_reg <= update && trigger;
  end

  always @(posedge clk) begin
    if (in_valid) value_reg <= value;
  end

  assign out_value   = value_reg;
  assign out_trigger = trigger_reg;

endmodule
