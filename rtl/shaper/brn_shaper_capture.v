// ============================================================================
// brn_shaper_capture.v : flat-top peak capture and pile-up of one lane
// ============================================================================

`include "brn_defs.vh"

module brn_shaper_capture (
    input  wire                         clk,
    input  wire                         rst_n,
    // Filtered sample
    input  wire                         in_valid,
    input  wire                         in_run,
    input  wire        [           1:0] in_slot,
    input  wire signed [          47:0] in_q,
    input  wire                         in_restart,
    input  wire                         in_settle,
    input  wire                         in_trigger,
    input  wire        [`BRN_TAG_W-1:0] in_tag,
    input  wire        [           6:0] in_rise,
    input  wire        [           6:0] in_span,
    input  wire        [           7:0] in_pileup_len,
    input  wire        [          15:0] in_gain,
    input  wire        [           5:0] in_shift,
    // First result: an ended capture, scaled when it ended normally
    output wire                         first_valid,
    output wire                         first_scale,
    output wire        [          46:0] first_peak,
    output wire        [          15:0] first_gain,
    output wire        [           5:0] first_shift,
    output wire        [           1:0] first_slot,
    output wire        [`BRN_TAG_W-1:0] first_tag,
    output wire                         first_pileup,
    output wire                         first_settle,
    // Second result: a trigger that ends at once with height 0
    output wire                         second_valid,
    output wire        [           1:0] second_slot,
    output wire        [`BRN_TAG_W-1:0] second_tag,
    output wire                         second_pileup,
    output wire                         second_settle
);

  localparam CHANNELS = 4;
  localparam TAG_W = `BRN_TAG_W;
  localparam Q_W = 48;
  localparam COUNT_W = 7;
  localparam GAP_W = 9;
  localparam [GAP_W-1:0] GAP_NONE = 9'd256;

  // ---- Capture state -----------------------------------------------------------

  wire        [CHANNELS-1:0] open_state;
  reg         [CHANNELS-1:0] open_next;
  reg         [CHANNELS-1:0] cap_settle_reg;
  reg         [ COUNT_W-1:0] count_reg                                            [0:CHANNELS-1];
  reg         [     Q_W-1:0] peak_reg                                             [0:CHANNELS-1];
  reg         [   TAG_W-1:0] tag_reg                                              [0:CHANNELS-1];
  reg         [        15:0] gain_reg                                             [0:CHANNELS-1];
  reg         [         5:0] shift_reg                                            [0:CHANNELS-1];
  reg         [   GAP_W-1:0] gap_reg                                              [0:CHANNELS-1];

  wire                       open = open_state[in_slot];
  wire        [ COUNT_W-1:0] count = count_reg[in_slot];
  wire signed [     Q_W-1:0] peak = peak_reg[in_slot];
  wire        [   GAP_W-1:0] gap = gap_reg[in_slot];

  // ---- Window and pile-up tests --------------------------------------------------

  // count is the distance of this sample from the trigger, the window is [k, l]
  wire        [ COUNT_W-1:0] count_now = count + 1'b1;
  wire                       window_first = (count_now == in_rise);
  wire                       window_end = (count_now >= in_span);
  wire                       higher = (in_q > peak);
  wire        [     Q_W-1:0] peak_now = (window_first || higher) ? in_q : peak;
  wire        [   GAP_W-1:0] distance = (gap >= GAP_NONE) ? GAP_NONE : gap + 1'b1;
  wire                       pre_pileup = (distance <= {1'b0, in_pileup_len});

  wire                       sample = in_valid && in_run;
  wire                       trigger = sample && in_trigger;
  wire                       cut = sample && open && (in_restart || in_trigger);
  wire                       done = sample && open && !cut && window_end;
  wire                       start = trigger && !pre_pileup;

  // Triggers on samples that never entered the filter end at once as settle
  wire                       orphan = in_valid && !in_run && in_trigger;

  // ---- State update ----------------------------------------------------------------

  // A lost open flag would leave a trigger without a result and a false one would send a
  // stale capture, so the flags are triplicated
  always @* begin
    open_next = open_state;
    if (sample && start) open_next[in_slot] = 1'b1;
    else if (sample && (cut || done)) open_next[in_slot] = 1'b0;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // A copy mismatch repairs itself in the next tick and is not reported
  wire open_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH      (CHANNELS),
      .RESET_VALUE({CHANNELS{1'b0}})
  ) u_open (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (open_next),
      .q       (open_state),
      .mismatch(open_mismatch)
  );

  integer channel;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        gap_reg[channel] <= GAP_NONE;
      end
    end else if (sample) begin
      if (trigger) gap_reg[in_slot] <= {GAP_W{1'b0}};
      else gap_reg[in_slot] <= distance;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      count_reg[in_slot]      <= {COUNT_W{1'b0}};
      cap_settle_reg[in_slot] <= in_settle;
      tag_reg[in_slot]        <= in_tag;
      gain_reg[in_slot]       <= in_gain;
      shift_reg[in_slot]      <= in_shift;
    end else if (sample && open) begin
      count_reg[in_slot] <= count_now;
      if (count_now >= in_rise) peak_reg[in_slot] <= peak_now;
    end
  end

  // ---- Results ---------------------------------------------------------------------

  reg             first_valid_reg;
  reg             first_scale_reg;
  reg [     46:0] first_peak_reg;
  reg [     15:0] first_gain_reg;
  reg [      5:0] first_shift_reg;
  reg [      1:0] first_slot_reg;
  reg [TAG_W-1:0] first_tag_reg;
  reg             first_pileup_reg;
  reg             first_settle_reg;
  reg             second_valid_reg;
  reg [      1:0] second_slot_reg;
  reg [TAG_W-1:0] second_tag_reg;
  reg             second_pileup_reg;
  reg             second_settle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg  <= 1'b0;
      second_valid_reg <= 1'b0;
    end else begin
      first_valid_reg  <= cut || done;
      second_valid_reg <= (trigger && pre_pileup) || orphan;
    end
  end

  // A negative peak gives height 0, so only the magnitude bits go on
  always @(posedge clk) begin
    first_scale_reg   <= done;
    first_peak_reg    <= peak_now[Q_W-1] ? 47'd0 : peak_now[46:0];
    first_gain_reg    <= gain_reg[in_slot];
    first_shift_reg   <= shift_reg[in_slot];
    first_slot_reg    <= in_slot;
    first_tag_reg     <= tag_reg[in_slot];
    first_pileup_reg  <= in_trigger;
    first_settle_reg  <= cap_settle_reg[in_slot] || in_restart;
    second_slot_reg   <= in_slot;
    second_tag_reg    <= in_tag;
    second_pileup_reg <= !orphan;
    second_settle_reg <= orphan || in_settle;
  end

  assign first_valid   = first_valid_reg;
  assign first_scale   = first_scale_reg;
  assign first_peak    = first_peak_reg;
  assign first_gain    = first_gain_reg;
  assign first_shift   = first_shift_reg;
  assign first_slot    = first_slot_reg;
  assign first_tag     = first_tag_reg;
  assign first_pileup  = first_pileup_reg;
  assign first_settle  = first_settle_reg;
  assign second_valid  = second_valid_reg;
  assign second_slot   = second_slot_reg;
  assign second_tag    = second_tag_reg;
  assign second_pileup = second_pileup_reg;
  assign second_settle = second_settle_reg;

endmodule
