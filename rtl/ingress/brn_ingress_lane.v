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
    input  wire [  `BRN_LANE_W-1:0] in_next_slot,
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
  localparam SLOT_W = `BRN_LANE_W;

  // ---- Channel state -----------------------------------------------------------

  reg  [HISTORY_W-1:0] history_reg                            [0:CHANNELS-1];
  reg  [   BASE_W-1:0] baseline_reg                           [0:CHANNELS-1];
  reg  [   HOLD_W-1:0] hold_reg                               [0:CHANNELS-1];
  reg  [ CHANNELS-1:0] armed_reg;
  reg  [ CHANNELS-1:0] fresh_reg;
  reg  [ CHANNELS-1:0] was_enabled_reg;

  reg  [HISTORY_W-1:0] history_next;
  reg  [   HOLD_W-1:0] hold_next;
  reg                  armed_next;
  reg  [ SAMPLE_W-1:0] older;
  reg                  trigger;

  wire [HISTORY_W-1:0] history = history_reg[in_slot];
  wire [   HOLD_W-1:0] hold = hold_reg[in_slot];
  wire                 armed = armed_reg[in_slot];
  wire                 fresh = fresh_reg[in_slot];
  wire                 was_enabled = was_enabled_reg[in_slot];

  // ---- Difference --------------------------------------------------------------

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

  // ---- Baseline of the sample ---------------------------------------------------

  // The baseline is read one tick ahead and written back one tick after its step is
  // formed. A sample of the channel in write-back takes the pending seed, or the old
  // baseline and the pending step, so the add never sits in front of the subtract.
  reg wb_pending_reg;
  reg [SLOT_W-1:0] wb_slot_reg;
  reg wb_seed_reg;
  reg [BASE_W-1:0] wb_target_reg;
  reg [BASE_W:0] wb_step_reg;
  reg [BASE_W-1:0] read_baseline_reg;
  reg forward_reg;

  wire [BASE_W-1:0] base_low = (forward_reg && wb_seed_reg) ? wb_target_reg : read_baseline_reg;
  wire [BASE_W:0] base_step = (forward_reg && !wb_seed_reg) ? wb_step_reg : {(BASE_W + 1) {1'b0}};

  wire [BASE_W-1:0] target = {in_sample, 8'd0};
  wire signed [BASE_W:0] error = {1'b0, target} - {1'b0, base_low} - base_step;
  wire signed [BASE_W:0] step = error >>> in_shift;

  // v uses the baseline from before this sample's update, and the carry out of the
  // fraction bits completes the integer part of base_low + base_step
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the carry of the fraction sum is needed
  wire [8:0] fraction_sum = {1'b0, base_low[7:0]} + {1'b0, base_step[7:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VALUE_W-1:0] value = {1'b0, in_sample} - {1'b0, base_low[BASE_W-1:8]} -
      base_step[BASE_W:8] - {{(VALUE_W - 1) {1'b0}}, fraction_sum[8]};

  // ---- Trigger and hold rules ------------------------------------------------

  wire allowed = in_enabled && in_processing && in_param_valid;
  wire seed = fresh || (in_enabled && !was_enabled);
  wire track = armed && (hold == {HOLD_W{1'b0}});

  // An uncorrectable parameter word freezes the channel, only the history moves on
  wire update = in_valid && !in_param_ue;

  always @* begin
    history_next = {history[HISTORY_W-SAMPLE_W-1:0], in_sample};
    hold_next    = hold;
    armed_next   = armed;
    trigger      = 1'b0;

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

  // ---- Baseline write-back ---------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_pending_reg <= 1'b0;
      forward_reg    <= 1'b0;
    end else begin
      wb_pending_reg <= update && (seed || track);
      forward_reg    <= update && (seed || track) && (in_slot == in_next_slot);
    end
  end

  always @(posedge clk) begin
    wb_slot_reg   <= in_slot;
    wb_seed_reg   <= seed;
    wb_target_reg <= target;
    wb_step_reg   <= step;
  end

  // The update lands between the old baseline and the target, so bit 22 is never set
  wire [BASE_W-1:0] wb_baseline = baseline_reg[wb_slot_reg];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BASE_W:0] wb_tracked = {1'b0, wb_baseline} + wb_step_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BASE_W-1:0] wb_baseline_next = wb_seed_reg ? wb_target_reg : wb_tracked[BASE_W-1:0];

  // The read for the next sample looks past the write-back of this tick
  wire read_hit = wb_pending_reg && (wb_slot_reg == in_next_slot);

  always @(posedge clk) begin
    read_baseline_reg <= read_hit ? wb_baseline_next : baseline_reg[in_next_slot];
  end

  // ---- State update ----------------------------------------------------------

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
        hold_reg[in_slot]        <= hold_next;
        armed_reg[in_slot]       <= armed_next;
        fresh_reg[in_slot]       <= 1'b0;
        was_enabled_reg[in_slot] <= in_enabled;
      end
      if (wb_pending_reg) baseline_reg[wb_slot_reg] <= wb_baseline_next;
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
