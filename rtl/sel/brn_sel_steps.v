// ============================================================================
// brn_sel_steps.v : channel enable pipeline and expected rail steps
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct

module brn_sel_steps #(
    parameter STEP_W = 19
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire [               `BRN_NUM_CHANNELS-1:0] chan_en_req,
    input  wire [`BRN_NUM_RAILS*`BRN_NUM_CHANNELS-1:0] rail_chmask,
    input  wire [  `BRN_NUM_CHANNELS*`BRN_SENSE_W-1:0] chan_step,
    output wire [               `BRN_NUM_CHANNELS-1:0] chan_en,
    output wire [                  `BRN_NUM_RAILS-1:0] step_valid,
    output wire [           `BRN_NUM_RAILS*STEP_W-1:0] step_value
);

  localparam NUM_CHANNELS = `BRN_NUM_CHANNELS;
  localparam NUM_RAILS = `BRN_NUM_RAILS;
  localparam SENSE_W = `BRN_SENSE_W;
  localparam HALF = NUM_CHANNELS / 2;
  localparam DELTA_W = SENSE_W + 1;
  localparam MASK_W = NUM_RAILS * NUM_CHANNELS;
  localparam DELTAS_W = NUM_CHANNELS * DELTA_W;
  localparam CAPTURE_W = NUM_RAILS + MASK_W + DELTAS_W;
  localparam PART_W = 16;
  localparam STAGE_W = NUM_RAILS + 2 * NUM_RAILS * PART_W;

  // ---- First stage: change and per-channel step -----------------------------

  wire [NUM_CHANNELS-1:0] chan_seen_q;
  wire [NUM_CHANNELS-1:0] switched_on = chan_en_req & ~chan_seen_q;
  wire [NUM_CHANNELS-1:0] switched_off = ~chan_en_req & chan_seen_q;

  reg [DELTAS_W-1:0] deltas;
  reg [NUM_RAILS-1:0] rail_changed;
  integer channel;
  integer rail;

  always @* begin
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
      if (switched_on[channel]) begin
        deltas[DELTA_W*channel+:DELTA_W] = {1'b0, chan_step[SENSE_W*channel+:SENSE_W]};
      end else if (switched_off[channel]) begin
        deltas[DELTA_W*channel+:DELTA_W] = -{1'b0, chan_step[SENSE_W*channel+:SENSE_W]};
      end else begin
        deltas[DELTA_W*channel+:DELTA_W] = {DELTA_W{1'b0}};
      end
    end

    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin
      rail_changed[rail] = |((switched_on | switched_off) &
          rail_chmask[NUM_CHANNELS*rail+:NUM_CHANNELS]);
    end
  end

  brn_tmr_reg #(
      .WIDTH      (NUM_CHANNELS),
      .RESET_VALUE({NUM_CHANNELS{1'b0}})
  ) u_seen (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (chan_en_req),
      .q       (chan_seen_q),
      .mismatch()
  );

  // The masks are captured with the steps, so both are those of the tick of
  // the change.
  wire [NUM_RAILS-1:0] changed_capture_q;
  wire [   MASK_W-1:0] chmask_q;
  wire [ DELTAS_W-1:0] deltas_q;

  brn_tmr_reg #(
      .WIDTH      (CAPTURE_W),
      .RESET_VALUE({CAPTURE_W{1'b0}})
  ) u_delta (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({rail_changed, rail_chmask, deltas}),
      .q       ({changed_capture_q, chmask_q, deltas_q}),
      .mismatch()
  );

  // ---- Second stage: two eight-channel sums per rail ------------------------

  reg signed [PART_W-1:0] part_low;
  reg signed [PART_W-1:0] part_high;
  reg [2*NUM_RAILS*PART_W-1:0] parts;

  always @* begin
    parts = {2 * NUM_RAILS * PART_W{1'b0}};
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin
      part_low  = {PART_W{1'b0}};
      part_high = {PART_W{1'b0}};
      for (channel = 0; channel < HALF; channel = channel + 1) begin
        if (chmask_q[NUM_CHANNELS*rail+channel]) begin
          part_low = part_low + {{(PART_W - DELTA_W) {deltas_q[DELTA_W*channel+DELTA_W-1]}},
                                 deltas_q[DELTA_W*channel+:DELTA_W]};
        end
        if (chmask_q[NUM_CHANNELS*rail+HALF+channel]) begin
          part_high = part_high + {
            {(PART_W - DELTA_W) {deltas_q[DELTA_W*(HALF+channel)+DELTA_W-1]}},
            deltas_q[DELTA_W*(HALF+channel)+:DELTA_W]
          };
        end
      end
      parts[PART_W*rail+:PART_W] = part_low;
      parts[PART_W*(NUM_RAILS+rail)+:PART_W] = part_high;
    end
  end

  wire [         NUM_RAILS-1:0] changed_q;
  wire [2*NUM_RAILS*PART_W-1:0] parts_q;

  brn_tmr_reg #(
      .WIDTH      (STAGE_W),
      .RESET_VALUE({STAGE_W{1'b0}})
  ) u_stage (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({changed_capture_q, parts}),
      .q       ({changed_q, parts_q}),
      .mismatch()
  );

  // ---- Third stage: rail steps and the channel enables ----------------------

  genvar index;
  generate
    for (index = 0; index < NUM_RAILS; index = index + 1) begin : g_rail
      wire signed [PART_W-1:0] low_q = parts_q[PART_W*index+:PART_W];
      wire signed [PART_W-1:0] high_q = parts_q[PART_W*(NUM_RAILS+index)+:PART_W];
      assign step_value[STEP_W*index+:STEP_W] =
          {{(STEP_W - PART_W) {low_q[PART_W-1]}}, low_q} +
          {{(STEP_W - PART_W) {high_q[PART_W-1]}}, high_q};
    end
  endgenerate

  assign step_valid = changed_q;

  // The enables leave in the tick the rails start their mask windows
  wire [NUM_CHANNELS-1:0] chan_held_q;

  brn_tmr_reg #(
      .WIDTH      (NUM_CHANNELS),
      .RESET_VALUE({NUM_CHANNELS{1'b0}})
  ) u_chan_hold (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (chan_seen_q),
      .q       (chan_held_q),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (NUM_CHANNELS),
      .RESET_VALUE({NUM_CHANNELS{1'b0}})
  ) u_chan_en (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (chan_held_q),
      .q       (chan_en),
      .mismatch()
  );

endmodule
