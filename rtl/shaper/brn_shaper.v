// ============================================================================
// brn_shaper.v : four trapezoidal shaper lanes with peak capture
// ============================================================================

`include "brn_defs.vh"

module brn_shaper (
    input  wire                                        clk,
    input  wire                                        rst_n,
    // Samples from ingress
    input  wire                                        smp_valid,
    input  wire [                     `BRN_LANE_W-1:0] smp_slot,
    input  wire [`BRN_NUM_LANES*(`BRN_SAMPLE_W+1)-1:0] smp_value,
    input  wire [                  `BRN_NUM_LANES-1:0] smp_trigger,
    input  wire [                      `BRN_TAG_W-1:0] smp_tag,
    // Configuration writes
    input  wire                                        cfg_wr_valid,
    output wire                                        cfg_wr_ready,
    input  wire                                        cfg_wr_bank,
    input  wire [                `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [                 `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [                 `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    // Results to coincidence
    output wire [                  `BRN_NUM_LANES-1:0] pk_valid,
    output wire [   `BRN_NUM_LANES*`BRN_CHANNEL_W-1:0] pk_channel,
    output wire [       `BRN_NUM_LANES*`BRN_TAG_W-1:0] pk_tag,
    output wire [    `BRN_NUM_LANES*`BRN_HEIGHT_W-1:0] pk_height,
    output wire [                  `BRN_NUM_LANES-1:0] pk_pileup,
    output wire [                  `BRN_NUM_LANES-1:0] pk_settle,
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
  localparam VALUE_W = `BRN_SAMPLE_W + 1;
  localparam TAG_W = `BRN_TAG_W;
  localparam HEIGHT_W = `BRN_HEIGHT_W;
  localparam CHANNEL_W = `BRN_CHANNEL_W;
  localparam TABLE_ENTRIES = 16;
  localparam [`BRN_LOG_W_ENTRY-1:0] LOG_ENTRY = {
    `BRN_EV_TABLE_UE, {(`BRN_LOG_ARG_W - `BRN_CFG_TABLE_W) {1'b0}}, `BRN_TABLE_SHAPER
  };

  // ---- Write decode ------------------------------------------------------------------

  // Address 4l + w is word w of lane l. Word 3 and addresses past 15 are dropped.
  wire             table_hit = (cfg_wr_table == `BRN_TABLE_SHAPER);
  wire             write = cfg_wr_valid && table_hit && (cfg_wr_addr < TABLE_ENTRIES);
  wire [LANES-1:0] lane_init;
  wire [LANES-1:0] lane_ue_report;
  wire [LANES-1:0] lane_wr_ready;

  assign cfg_wr_ready = table_hit && init_done && (&lane_wr_ready);
  assign init_done    = &lane_init;

  // ---- Scrub and error reports of the lanes --------------------------------------------

  localparam COUNT_W = `BRN_ERR_COUNT_W;

  wire [        LANES-1:0] lane_scrub_ready;
  wire [        LANES-1:0] lane_scrub_rsp_valid;
  wire [        LANES-1:0] lane_scrub_corrected;
  wire [        LANES-1:0] lane_scrub_ue;
  wire [LANES*COUNT_W-1:0] lane_fn_corrected;
  wire [LANES*COUNT_W-1:0] lane_fn_ue;
  wire [      2*LANES-1:0] lane_param_ue;

  function [COUNT_W-1:0] saturated_total;
    input [LANES*COUNT_W-1:0] counts;
    reg [COUNT_W+1:0] total;
    integer index;
    begin
      total = {(COUNT_W + 2) {1'b0}};
      for (index = 0; index < LANES; index = index + 1)
      total = total + {2'b00, counts[index*COUNT_W+:COUNT_W]};
      saturated_total = (total > {2'b00, {COUNT_W{1'b1}}}) ? {COUNT_W{1'b1}} : total[COUNT_W-1:0];
    end
  endfunction

  assign s_scrub_ready = |lane_scrub_ready;
  assign scrub_rsp_valid = |lane_scrub_rsp_valid;
  assign scrub_rsp_corrected = |lane_scrub_corrected;
  assign scrub_rsp_uncorrectable = |lane_scrub_ue;
  wire [`BRN_ERR_COUNT_W-1:0] fn_corrected_next;
  wire [`BRN_ERR_COUNT_W-1:0] fn_uncorrectable_next;

  assign fn_corrected_next = saturated_total(lane_fn_corrected);
  assign fn_uncorrectable_next = saturated_total(lane_fn_ue);
  assign param_ue = lane_param_ue[1:0] | lane_param_ue[3:2] | lane_param_ue[5:4] | lane_param_ue[7:6];

  // ---- Lanes -------------------------------------------------------------------------

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [1:0] LANE_ID = lane;

      wire [1:0] result_slot;

      brn_shaper_lane #(
          .LANE(lane)
      ) u_lane (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .init_done              (lane_init[lane]),
          .in_valid               (smp_valid),
          .in_slot                (smp_slot),
          .in_value               (smp_value[lane*VALUE_W+:VALUE_W]),
          .in_trigger             (smp_trigger[lane]),
          .in_tag                 (smp_tag),
          .wr_valid               (write && (cfg_wr_addr[3:2] == LANE_ID)),
          .wr_bank                (cfg_wr_bank),
          .wr_word                (cfg_wr_addr[1:0]),
          .wr_data                (cfg_wr_data),
          .wr_ready               (lane_wr_ready[lane]),
          .ue_report              (lane_ue_report[lane]),
          .s_scrub_valid          (s_scrub_valid),
          .s_scrub_ready          (lane_scrub_ready[lane]),
          .s_scrub_addr           (s_scrub_addr),
          .scrub_rsp_valid        (lane_scrub_rsp_valid[lane]),
          .scrub_rsp_corrected    (lane_scrub_corrected[lane]),
          .scrub_rsp_uncorrectable(lane_scrub_ue[lane]),
          .fn_corrected           (lane_fn_corrected[lane*COUNT_W+:COUNT_W]),
          .fn_uncorrectable       (lane_fn_ue[lane*COUNT_W+:COUNT_W]),
          .param_ue               (lane_param_ue[2*lane+:2]),
          .pk_valid               (pk_valid[lane]),
          .pk_slot                (result_slot),
          .pk_tag                 (pk_tag[lane*TAG_W+:TAG_W]),
          .pk_height              (pk_height[lane*HEIGHT_W+:HEIGHT_W]),
          .pk_pileup              (pk_pileup[lane]),
          .pk_settle              (pk_settle[lane])
      );

      assign pk_channel[lane*CHANNEL_W+:CHANNEL_W] = {LANE_ID, result_slot};
    end
  endgenerate

  // ---- Event log -------------------------------------------------------------------------

  localparam DROP_W = 6;

  // Each new bad word of a tick raises one entry. One can take the port and the others are
  // counted, and the count leaves as one drop pulse a tick.
  reg                 log_valid_reg;
  reg     [COUNT_W:0] ue_count;
  integer             count_index;

  // The lane counts are summed at full width because the MEM_ERR total saturates
  always @* begin
    ue_count = {(COUNT_W + 1) {1'b0}};
    for (count_index = 0; count_index < LANES; count_index = count_index + 1)
    ue_count = ue_count + {1'b0, lane_fn_ue[count_index*COUNT_W+:COUNT_W]};
  end

  wire log_free = !log_valid_reg || m_log_ready;
  wire log_request = |lane_ue_report;
  wire [COUNT_W:0] log_lost = (log_free && log_request) ? ue_count - 1'b1 : ue_count;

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

  // ---- Functional error report -------------------------------------------------------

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
