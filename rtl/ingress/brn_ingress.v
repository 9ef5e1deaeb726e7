// ============================================================================
// brn_ingress.v : ADC stream deinterleave, baseline and fast trigger
// ============================================================================

`include "brn_defs.vh"

module brn_ingress (
    input  wire                                        clk,
    input  wire                                        rst_n,
    // ADC streams
    input  wire [    `BRN_NUM_LANES*`BRN_SAMPLE_W-1:0] adc_data,
    input  wire                                        adc_frame,
    // System bus
    input  wire [                     `BRN_TICK_W-1:0] local_tick,
    input  wire                                        cur_parity,
    input  wire                                        cur_bank,
    input  wire                                        processing_en,
    input  wire [               `BRN_NUM_CHANNELS-1:0] chan_active,
    // Configuration writes
    input  wire                                        cfg_wr_valid,
    output wire                                        cfg_wr_ready,
    input  wire                                        cfg_wr_bank,
    input  wire [                `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [                 `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [                 `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    // Samples to the shaper
    output wire                                        smp_valid,
    output wire [                     `BRN_LANE_W-1:0] smp_slot,
    output wire [`BRN_NUM_LANES*(`BRN_SAMPLE_W+1)-1:0] smp_value,
    output wire [                  `BRN_NUM_LANES-1:0] smp_trigger,
    output wire [                      `BRN_TAG_W-1:0] smp_tag,
    // Channel triggers to coincidence and histogram
    output wire [                  `BRN_NUM_LANES-1:0] trig_valid,
    output wire [                     `BRN_LANE_W-1:0] trig_slot,
    output wire [                      `BRN_TAG_W-1:0] trig_tag,
    // Event log
    output wire                                        m_log_valid,
    input  wire                                        m_log_ready,
    output wire [                `BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                                        log_drop_pulse,
    output wire                                        init_done,
    // Scrub client and error reports
    input  wire                                        s_scrub_valid,
    output wire                                        s_scrub_ready,
    input  wire [               `BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                                        scrub_rsp_valid,
    output wire                                        scrub_rsp_corrected,
    output wire                                        scrub_rsp_uncorrectable,
    output wire [                `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [                `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire [                                 1:0] param_ue
);

  localparam LANES = `BRN_NUM_LANES;
  localparam SAMPLE_W = `BRN_SAMPLE_W;
  localparam VALUE_W = SAMPLE_W + 1;
  localparam LANE_W = `BRN_LANE_W;
  localparam TICK_W = `BRN_TICK_W;

  // Ticks from a sample on adc_data to its smp_* output
  localparam LATENCY = 4;
  localparam [TICK_W-1:0] TAG_BACKDATE = LATENCY - 1;
  localparam [`BRN_LOG_W_ENTRY-1:0] LOG_ENTRY = {
    `BRN_EV_TABLE_UE, {(`BRN_LOG_ARG_W - `BRN_CFG_TABLE_W) {1'b0}}, `BRN_TABLE_INGRESS
  };

  // ---- Slot counter ----------------------------------------------------------

  reg  [           LANE_W-1:0] slot_reg;
  reg  [`BRN_NUM_CHANNELS-1:0] chan_active_reg;
  wire [           LANE_W-1:0] slot_now = adc_frame ? {LANE_W{1'b0}} : slot_reg + 1'b1;
  wire [            LANES-1:0] enabled_now;

  // The slot counter starts at 3 so that the first tick after reset is slot 0
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg        <= {LANE_W{1'b1}};
      chan_active_reg <= {`BRN_NUM_CHANNELS{1'b0}};
    end else begin
      slot_reg        <= slot_now;
      chan_active_reg <= chan_active;
    end
  end

  // Enables act from the tick after the change, so the registered copy is used
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_enable
      assign enabled_now[lane] = chan_active_reg[4*lane+slot_now];
    end
  endgenerate

  // ---- Parameter table ----------------------------------------------------------

  wire                        table_rsp_valid;
  wire [  LANES*SAMPLE_W-1:0] table_thresh;
  wire [  LANES*SAMPLE_W-1:0] table_rearm;
  wire [         LANES*4-1:0] table_shift;
  wire [         LANES*3-1:0] table_gap_index;
  wire [        LANES*16-1:0] table_hold;
  wire [           LANES-1:0] table_ue;
  wire                        table_ue_report;
  wire [  `BRN_ERR_COUNT_W:0] table_ue_count;

  wire [`BRN_ERR_COUNT_W-1:0] fn_corrected_next;
  wire [`BRN_ERR_COUNT_W-1:0] fn_uncorrectable_next;

  brn_ingress_table u_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .rd_en                  (1'b1),
      .rd_bank                (cur_bank),
      .rd_slot                (slot_now),
      .rsp_valid              (table_rsp_valid),
      .rsp_thresh             (table_thresh),
      .rsp_rearm              (table_rearm),
      .rsp_shift              (table_shift),
      .rsp_gap_index          (table_gap_index),
      .rsp_hold               (table_hold),
      .rsp_ue                 (table_ue),
      .cfg_wr_valid           (cfg_wr_valid),
      .cfg_wr_ready           (cfg_wr_ready),
      .cfg_wr_bank            (cfg_wr_bank),
      .cfg_wr_table           (cfg_wr_table),
      .cfg_wr_addr            (cfg_wr_addr),
      .cfg_wr_data            (cfg_wr_data),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (s_scrub_ready),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .fn_corrected           (fn_corrected_next),
      .fn_uncorrectable       (fn_uncorrectable_next),
      .param_ue               (param_ue),
      .ue_report              (table_ue_report),
      .ue_count               (table_ue_count)
  );

  // ---- Sample pipeline ---------------------------------------------------------

  // Stages 1 and 2 wait for the parameter read issued in the port tick
  reg                      s1_valid_reg;
  reg                      s2_valid_reg;
  reg                      s3_valid_reg;
  reg                      out_valid_reg;
  reg [        LANE_W-1:0] s1_slot_reg;
  reg [        LANE_W-1:0] s2_slot_reg;
  reg [        LANE_W-1:0] s3_slot_reg;
  reg [        LANE_W-1:0] out_slot_reg;
  reg [LANES*SAMPLE_W-1:0] s1_sample_reg;
  reg [LANES*SAMPLE_W-1:0] s2_sample_reg;
  reg [LANES*SAMPLE_W-1:0] s3_sample_reg;
  reg [         LANES-1:0] s1_enabled_reg;
  reg [         LANES-1:0] s2_enabled_reg;
  reg [         LANES-1:0] s3_enabled_reg;
  reg [               1:0] s1_period_reg;
  reg [               1:0] s2_period_reg;
  reg [               1:0] s3_period_reg;
  reg [               1:0] out_period_reg;
  reg                      s1_processing_reg;
  reg                      s2_processing_reg;
  reg                      s3_processing_reg;
  reg [        TICK_W-1:0] out_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg  <= 1'b0;
      s2_valid_reg  <= 1'b0;
      s3_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg  <= 1'b1;
      s2_valid_reg  <= s1_valid_reg;
      s3_valid_reg  <= s2_valid_reg;
      out_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_slot_reg       <= slot_now;
    s1_sample_reg     <= adc_data;
    s1_enabled_reg    <= enabled_now;
    s1_period_reg     <= {cur_bank, cur_parity};
    s1_processing_reg <= processing_en;

    s2_slot_reg       <= s1_slot_reg;
    s2_sample_reg     <= s1_sample_reg;
    s2_enabled_reg    <= s1_enabled_reg;
    s2_period_reg     <= s1_period_reg;
    s2_processing_reg <= s1_processing_reg;

    s3_slot_reg       <= s2_slot_reg;
    s3_sample_reg     <= s2_sample_reg;
    s3_enabled_reg    <= s2_enabled_reg;
    s3_period_reg     <= s2_period_reg;
    s3_processing_reg <= s2_processing_reg;

    out_slot_reg      <= s3_slot_reg;
    out_period_reg    <= s3_period_reg;
    out_time_reg      <= local_tick - TAG_BACKDATE;
  end

  // ---- Parameters of the stage-3 sample ----------------------------------------

  reg                      s3_param_valid_reg;
  reg [         LANES-1:0] s3_param_ue_reg;
  reg [LANES*SAMPLE_W-1:0] s3_thresh_reg;
  reg [LANES*SAMPLE_W-1:0] s3_rearm_reg;
  reg [       LANES*4-1:0] s3_shift_reg;
  reg [       LANES*3-1:0] s3_gap_index_reg;
  reg [      LANES*16-1:0] s3_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_param_valid_reg <= 1'b0;
      s3_param_ue_reg    <= {LANES{1'b0}};
    end else begin
      s3_param_valid_reg <= table_rsp_valid;
      s3_param_ue_reg    <= table_ue & {LANES{table_rsp_valid}};
    end
  end

  // Before the table is initialized the parameters read as the zero word
  always @(posedge clk) begin
    s3_thresh_reg    <= table_rsp_valid ? table_thresh : {LANES * SAMPLE_W{1'b0}};
    s3_rearm_reg     <= table_rsp_valid ? table_rearm : {LANES * SAMPLE_W{1'b0}};
    s3_shift_reg     <= table_rsp_valid ? table_shift : {LANES{4'd4}};
    s3_gap_index_reg <= table_rsp_valid ? table_gap_index : {LANES * 3{1'b0}};
    s3_hold_reg      <= table_rsp_valid ? table_hold : {LANES * 16{1'b0}};
  end

  // ---- Lanes -------------------------------------------------------------------

  wire [LANES*VALUE_W-1:0] lane_value;
  wire [        LANES-1:0] lane_trigger;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      brn_ingress_lane u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .in_valid      (s3_valid_reg),
          .in_slot       (s3_slot_reg),
          .in_next_slot  (s2_slot_reg),
          .in_sample     (s3_sample_reg[lane*SAMPLE_W+:SAMPLE_W]),
          .in_enabled    (s3_enabled_reg[lane]),
          .in_processing (s3_processing_reg),
          .in_param_valid(s3_param_valid_reg),
          .in_param_ue   (s3_param_ue_reg[lane]),
          .in_thresh     (s3_thresh_reg[lane*SAMPLE_W+:SAMPLE_W]),
          .in_rearm      (s3_rearm_reg[lane*SAMPLE_W+:SAMPLE_W]),
          .in_shift      (s3_shift_reg[lane*4+:4]),
          .in_gap_index  (s3_gap_index_reg[lane*3+:3]),
          .in_hold       (s3_hold_reg[lane*16+:16]),
          .out_value     (lane_value[lane*VALUE_W+:VALUE_W]),
          .out_trigger   (lane_trigger[lane])
      );
    end
  endgenerate

  // ---- Outputs -------------------------------------------------------------------

  assign smp_valid   = out_valid_reg;
  assign smp_slot    = out_slot_reg;
  assign smp_value   = lane_value;
  assign smp_trigger = lane_trigger;
  assign smp_tag     = {out_period_reg, out_time_reg};
  assign trig_valid  = lane_trigger;
  assign trig_slot   = out_slot_reg;
  assign trig_tag    = {out_period_reg, out_time_reg};

  // ---- Event log -------------------------------------------------------------------

  localparam COUNT_W = `BRN_ERR_COUNT_W;
  localparam DROP_W = 6;

  // Each new bad word of a tick raises one entry. One can take the port and the others are
  // counted, and the count leaves as one drop pulse a tick.
  reg log_valid_reg;

  wire log_free = !log_valid_reg || m_log_ready;
  wire log_request = table_ue_report;
  wire [COUNT_W:0] log_lost = (log_free && log_request) ? table_ue_count - 1'b1 : table_ue_count;

  brn_log_drop #(
      .COUNT_W(DROP_W),
      .LOST_W (COUNT_W + 1)
  ) u_log_drop (
      .clk           (clk),
      .rst_n         (rst_n),
      .lost          (log_lost),
      .log_drop_pulse(log_drop_pulse)
  );

  always @(posedge clk) begin
    if (!rst_n) log_valid_reg <= 1'b0;
    else if (log_free) log_valid_reg <= log_request;
  end

  assign m_log_valid = log_valid_reg;
  assign m_log_data  = LOG_ENTRY;

  // ---- Functional error report -----------------------------------------------

  // The flags leave a register so that no unit input reaches them in the same tick
  brn_err_report u_err_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .we                (1'b1),
      .corrected_next    (fn_corrected_next),
      .uncorrectable_next(fn_uncorrectable_next),
      .corrected         (fn_corrected),
      .uncorrectable     (fn_uncorrectable)
  );

endmodule
