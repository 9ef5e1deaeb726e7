// ============================================================================
// brn_shaper_lane.v : one time-shared shaper lane of four channels
// ============================================================================

`include "brn_defs.vh"

module brn_shaper_lane #(
    parameter LANE = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    output wire                         init_done,
    // Samples of this lane
    input  wire                         in_valid,
    input  wire [                  1:0] in_slot,
    input  wire [                 14:0] in_value,
    input  wire                         in_trigger,
    input  wire [       `BRN_TAG_W-1:0] in_tag,
    // Table writes of this lane
    input  wire                         wr_valid,
    input  wire                         wr_bank,
    input  wire [                  1:0] wr_word,
    input  wire [                 31:0] wr_data,
    output wire                         wr_ready,
    output wire                         ue_report,
    // Scrub client of this lane and error reports
    input  wire                         s_scrub_valid,
    output wire                         s_scrub_ready,
    input  wire [`BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                         scrub_rsp_valid,
    output wire                         scrub_rsp_corrected,
    output wire                         scrub_rsp_uncorrectable,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire [                  1:0] param_ue,
    // Results
    output wire                         pk_valid,
    output wire [                  1:0] pk_slot,
    output wire [       `BRN_TAG_W-1:0] pk_tag,
    output wire [    `BRN_HEIGHT_W-1:0] pk_height,
    output wire                         pk_pileup,
    output wire                         pk_settle
);

  localparam TAG_W = `BRN_TAG_W;
  localparam HEIGHT_W = `BRN_HEIGHT_W;
  localparam CHANNELS = 4;
  localparam [6:0] RISE_MIN = 7'd8;
  localparam [6:0] RISE_MAX = 7'd64;
  localparam [5:0] FLAT_MIN = 6'd4;
  localparam [5:0] FLAT_MAX = 6'd32;
  localparam RESULT_W = 2 + TAG_W + HEIGHT_W + 2;
  localparam ENTRY_W = 2 * RESULT_W + 1;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_COUNT_W = 4;

  // ---- Settings table ------------------------------------------------------------

  wire        table_init;
  wire        filter_init;
  wire        table_rsp_valid;
  wire [ 6:0] table_rise;
  wire [ 5:0] table_flat;
  wire [ 7:0] table_pileup_pre;
  wire [23:0] table_pz;
  wire [15:0] table_gain;
  wire [ 5:0] table_shift;
  wire        table_ue;

  brn_shaper_table #(
      .LANE(LANE)
  ) u_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (table_init),
      .rd_en                  (in_valid),
      .rd_bank                (in_tag[`BRN_TAG_BANK]),
      .rsp_valid              (table_rsp_valid),
      .rsp_rise               (table_rise),
      .rsp_flat               (table_flat),
      .rsp_pileup_pre         (table_pileup_pre),
      .rsp_pz                 (table_pz),
      .rsp_gain               (table_gain),
      .rsp_shift              (table_shift),
      .rsp_ue                 (table_ue),
      .wr_valid               (wr_valid),
      .wr_bank                (wr_bank),
      .wr_word                (wr_word),
      .wr_data                (wr_data),
      .wr_ready               (wr_ready),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (s_scrub_ready),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .fn_corrected           (fn_corrected),
      .fn_uncorrectable       (fn_uncorrectable),
      .param_ue               (param_ue),
      .ue_report              (ue_report)
  );

  assign init_done = table_init && filter_init;

  // ---- Entry pipeline while the settings are read ---------------------------------

  // A sample runs through the filter only once every lane memory is initialized
  reg             s1_valid_reg;
  reg             s2_valid_reg;
  reg             s3_valid_reg;
  reg             s1_run_reg;
  reg             s2_run_reg;
  reg             s3_run_reg;
  reg [      1:0] s1_slot_reg;
  reg [      1:0] s2_slot_reg;
  reg [      1:0] s3_slot_reg;
  reg [     14:0] s1_value_reg;
  reg [     14:0] s2_value_reg;
  reg [     14:0] s3_value_reg;
  reg             s1_trigger_reg;
  reg             s2_trigger_reg;
  reg             s3_trigger_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg [TAG_W-1:0] s2_tag_reg;
  reg [TAG_W-1:0] s3_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s1_run_reg   <= 1'b0;
      s2_run_reg   <= 1'b0;
      s3_run_reg   <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s1_run_reg   <= in_valid && init_done;
      s2_run_reg   <= s1_run_reg;
      s3_run_reg   <= s2_run_reg && table_rsp_valid;
    end
  end

  always @(posedge clk) begin
    s1_slot_reg    <= in_slot;
    s2_slot_reg    <= s1_slot_reg;
    s3_slot_reg    <= s2_slot_reg;
    s1_value_reg   <= in_value;
    s2_value_reg   <= s1_value_reg;
    s3_value_reg   <= s2_value_reg;
    s1_trigger_reg <= in_trigger;
    s2_trigger_reg <= s1_trigger_reg;
    s3_trigger_reg <= s2_trigger_reg;
    s1_tag_reg     <= in_tag;
    s2_tag_reg     <= s1_tag_reg;
    s3_tag_reg     <= s2_tag_reg;
  end

  reg        s3_ue_reg;
  reg [ 6:0] s3_rise_raw_reg;
  reg [ 5:0] s3_flat_raw_reg;
  reg [ 7:0] s3_pileup_pre_reg;
  reg [23:0] s3_pz_reg;
  reg [15:0] s3_gain_reg;
  reg [ 5:0] s3_shift_reg;

  always @(posedge clk) begin
    s3_ue_reg         <= table_ue;
    s3_rise_raw_reg   <= table_rise;
    s3_flat_raw_reg   <= table_flat;
    s3_pileup_pre_reg <= table_pileup_pre;
    s3_pz_reg         <= table_pz;
    s3_gain_reg       <= table_gain;
    s3_shift_reg      <= table_shift;
  end

  // ---- Settings in force and lane restart ------------------------------------------

  // The settings of the last good read stay in force. A change of RISE, FLAT or PZ, or an
  // uncorrectable settings word, restarts all four channels of the lane.
  reg [6:0] lane_rise_reg;
  reg [5:0] lane_flat_reg;
  reg [7:0] lane_pileup_pre_reg;
  reg [23:0] lane_pz_reg;
  reg [15:0] lane_gain_reg;
  reg [5:0] lane_shift_reg;

  wire               new_shape = (s3_rise_raw_reg != lane_rise_reg) ||
      (s3_flat_raw_reg != lane_flat_reg) || (s3_pz_reg != lane_pz_reg);
  wire change = s3_ue_reg || new_shape;
  wire take = s3_run_reg && !s3_ue_reg;
  wire [6:0] rise_raw = s3_ue_reg ? lane_rise_reg : s3_rise_raw_reg;
  wire [5:0] flat_raw = s3_ue_reg ? lane_flat_reg : s3_flat_raw_reg;
  wire [7:0] pileup_pre = s3_ue_reg ? lane_pileup_pre_reg : s3_pileup_pre_reg;
  wire [23:0] pz = s3_ue_reg ? lane_pz_reg : s3_pz_reg;
  wire [15:0] gain = s3_ue_reg ? lane_gain_reg : s3_gain_reg;
  wire [5:0] shift = s3_ue_reg ? lane_shift_reg : s3_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_rise_reg       <= 7'd0;
      lane_flat_reg       <= 6'd0;
      lane_pileup_pre_reg <= 8'd0;
      lane_pz_reg         <= 24'd0;
      lane_gain_reg       <= 16'd0;
      lane_shift_reg      <= 6'd0;
    end else if (take) begin
      lane_rise_reg       <= s3_rise_raw_reg;
      lane_flat_reg       <= s3_flat_raw_reg;
      lane_pileup_pre_reg <= s3_pileup_pre_reg;
      lane_pz_reg         <= s3_pz_reg;
      lane_gain_reg       <= s3_gain_reg;
      lane_shift_reg      <= s3_shift_reg;
    end
  end

  // ---- Pending restarts ----------------------------------------------------------------

  // A channel restarts at its next sample after a lane restart, and after an upset that the
  // filter found in its stages. The mask is triplicated because a lost bit would leave the
  // channel's sums wrong for good.
  wire [CHANNELS-1:0] filter_upset;
  wire [CHANNELS-1:0] pending;
  reg  [CHANNELS-1:0] pending_next;

  always @* begin
    pending_next = pending;
    if (s3_run_reg) begin
      if (change) pending_next = {CHANNELS{1'b1}};
      pending_next[s3_slot_reg] = 1'b0;
    end
    pending_next = pending_next | filter_upset;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // A copy mismatch repairs itself in the next tick and is not reported
  wire pending_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH      (CHANNELS),
      .RESET_VALUE({CHANNELS{1'b1}})
  ) u_pending (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (pending_next),
      .q       (pending),
      .mismatch(pending_mismatch)
  );

  wire restart_here = s3_run_reg && (pending[s3_slot_reg] || change);

  // ---- Clamped settings -------------------------------------------------------------

  wire [6:0] rise = (rise_raw < RISE_MIN) ? RISE_MIN : (rise_raw > RISE_MAX) ? RISE_MAX : rise_raw;
  wire [5:0] flat = (flat_raw < FLAT_MIN) ? FLAT_MIN : (flat_raw > FLAT_MAX) ? FLAT_MAX : flat_raw;
  wire [6:0] span = rise + {1'b0, flat};
  wire [7:0] pileup_len = (pileup_pre > {1'b0, span}) ? pileup_pre : {1'b0, span};

  // ---- Filter ------------------------------------------------------------------------

  // Side band fields, carried beside the filter to the capture stage
  localparam SIDE_SPAN = 0;
  localparam SIDE_RISE = 7;
  localparam SIDE_PILEUP = 14;
  localparam SIDE_SHIFT = 22;
  localparam SIDE_GAIN = 28;
  localparam SIDE_TAG = 44;
  localparam SIDE_TRIGGER = SIDE_TAG + TAG_W;
  localparam SIDE_W = SIDE_TRIGGER + 1;

  wire [SIDE_W-1:0] side_in = {s3_trigger_reg, s3_tag_reg, gain, shift, pileup_len, rise, span};
  wire [SIDE_W-1:0] side_out;
  wire              filter_valid;
  wire              filter_run;
  wire [       1:0] filter_slot;
  wire [      47:0] filter_q;
  wire              filter_restart;
  wire              filter_settle;

  brn_shaper_filter #(
      .SIDE_W(SIDE_W)
  ) u_filter (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (filter_init),
      .in_valid   (s3_valid_reg),
      .in_run     (s3_run_reg),
      .in_slot    (s3_slot_reg),
      .in_value   (s3_value_reg),
      .in_rise    (rise),
      .in_span    (span),
      .in_pz      (pz),
      .in_restart (restart_here),
      .in_side    (side_in),
      .out_valid  (filter_valid),
      .out_run    (filter_run),
      .out_slot   (filter_slot),
      .out_q      (filter_q),
      .out_restart(filter_restart),
      .out_settle (filter_settle),
      .out_side   (side_out),
      .out_upset  (filter_upset)
  );

  wire             side_trigger = side_out[SIDE_TRIGGER];
  wire [TAG_W-1:0] side_tag = side_out[SIDE_TAG+:TAG_W];
  wire [     15:0] side_gain = side_out[SIDE_GAIN+:16];
  wire [      5:0] side_shift = side_out[SIDE_SHIFT+:6];
  wire [      7:0] side_pileup_len = side_out[SIDE_PILEUP+:8];
  wire [      6:0] side_rise = side_out[SIDE_RISE+:7];
  wire [      6:0] side_span = side_out[SIDE_SPAN+:7];

  // ---- Capture -------------------------------------------------------------------------

  wire             first_valid;
  wire             first_scale;
  wire [     46:0] first_peak;
  wire [     15:0] first_gain;
  wire [      5:0] first_shift;
  wire [      1:0] first_slot;
  wire [TAG_W-1:0] first_tag;
  wire             first_pileup;
  wire             first_settle;
  wire             second_valid;
  wire [      1:0] second_slot;
  wire [TAG_W-1:0] second_tag;
  wire             second_pileup;
  wire             second_settle;

  brn_shaper_capture u_capture (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (filter_valid),
      .in_run       (filter_run),
      .in_slot      (filter_slot),
      .in_q         (filter_q),
      .in_restart   (filter_restart),
      .in_settle    (filter_settle),
      .in_trigger   (side_trigger),
      .in_tag       (side_tag),
      .in_rise      (side_rise),
      .in_span      (side_span),
      .in_pileup_len(side_pileup_len),
      .in_gain      (side_gain),
      .in_shift     (side_shift),
      .first_valid  (first_valid),
      .first_scale  (first_scale),
      .first_peak   (first_peak),
      .first_gain   (first_gain),
      .first_shift  (first_shift),
      .first_slot   (first_slot),
      .first_tag    (first_tag),
      .first_pileup (first_pileup),
      .first_settle (first_settle),
      .second_valid (second_valid),
      .second_slot  (second_slot),
      .second_tag   (second_tag),
      .second_pileup(second_pileup),
      .second_settle(second_settle)
  );

  // ---- Normalization -----------------------------------------------------------------

  localparam NOTE_W = 2 + TAG_W + 2;
  localparam NORM_SIDE_W = 2 + 2 * NOTE_W;

  wire [NORM_SIDE_W-1:0] norm_side_in = {
    second_valid,
    first_valid,
    second_settle,
    second_pileup,
    second_tag,
    second_slot,
    first_settle,
    first_pileup,
    first_tag,
    first_slot
  };
  wire [NORM_SIDE_W-1:0] norm_side_out;
  wire norm_valid;
  wire [HEIGHT_W-1:0] norm_height;

  brn_shaper_norm #(
      .SIDE_W(NORM_SIDE_W)
  ) u_norm (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (first_valid || second_valid),
      .in_scale  (first_scale),
      .in_peak   (first_peak),
      .in_gain   (first_gain),
      .in_shift  (first_shift),
      .in_side   (norm_side_in),
      .out_valid (norm_valid),
      .out_height(norm_height),
      .out_side  (norm_side_out)
  );

  wire norm_second_valid = norm_side_out[NORM_SIDE_W-1];
  wire norm_first_valid = norm_side_out[NORM_SIDE_W-2];
  wire [NOTE_W-1:0] norm_second_note = norm_side_out[2*NOTE_W-1:NOTE_W];
  wire [NOTE_W-1:0] norm_first_note = norm_side_out[NOTE_W-1:0];

  // Result word: {settle, pileup, height, tag, slot}
  wire [RESULT_W-1:0] first_result = {
    norm_first_note[NOTE_W-1-:2], norm_height, norm_first_note[NOTE_W-3:0]
  };
  wire [RESULT_W-1:0] second_result = {
    norm_second_note[NOTE_W-1-:2], {HEIGHT_W{1'b0}}, norm_second_note[NOTE_W-3:0]
  };

  // ---- Result queue ----------------------------------------------------------------------

  // A sample can end an open capture and flag a new trigger at once, so an entry holds
  // up to two results. The output takes one result a tick.
  wire [ENTRY_W-1:0] entry = norm_first_valid ?
      {norm_second_valid, second_result, first_result} :
      {1'b0, second_result, second_result};
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue cannot overflow (see the shaper details), which the bound checker asserts
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_out_valid;
  wire [ENTRY_W-1:0] queue_out_data;
  wire queue_pop;

  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is checked through the bound checker only
  wire [FIFO_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(FIFO_COUNT_W),
      .TMR    (1)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(norm_valid),
      .s_ready(queue_in_ready),
      .s_data (entry),
      .m_valid(queue_out_valid),
      .m_ready(queue_pop),
      .m_data (queue_out_data),
      .count  (queue_count)
  );

  // ---- Output ----------------------------------------------------------------------------

  reg                 second_phase_reg;
  reg                 pk_valid_reg;
  reg  [RESULT_W-1:0] pk_result_reg;

  wire                head_two = queue_out_data[ENTRY_W-1];
  wire [RESULT_W-1:0] head_first = queue_out_data[RESULT_W-1:0];
  wire [RESULT_W-1:0] head_second = queue_out_data[2*RESULT_W-1:RESULT_W];

  assign queue_pop = queue_out_valid && (second_phase_reg || !head_two);

  always @(posedge clk) begin
    if (!rst_n) begin
      second_phase_reg <= 1'b0;
      pk_valid_reg     <= 1'b0;
    end else begin
      second_phase_reg <= queue_out_valid && !second_phase_reg && head_two;
      pk_valid_reg     <= queue_out_valid;
    end
  end

  always @(posedge clk) begin
    pk_result_reg <= second_phase_reg ? head_second : head_first;
  end

  assign pk_settle = pk_result_reg[RESULT_W-1];
  assign pk_pileup = pk_result_reg[RESULT_W-2];
  assign pk_height = pk_result_reg[RESULT_W-3-:HEIGHT_W];
  assign pk_tag    = pk_result_reg[TAG_W+1:2];
  assign pk_slot   = pk_result_reg[1:0];
  assign pk_valid  = pk_valid_reg;

endmodule
