// ============================================================================
// brn_coinc.v : coincidence unit, event assembly and fate decision
// ============================================================================

`include "brn_defs.vh"

module brn_coinc #(
    parameter INGRESS_LATENCY = 4
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [                  `BRN_TICK_W-1:0] local_tick,
    input  wire [                              1:0] bank_usable,
    input  wire                                     cfg_wr_valid,
    output wire                                     cfg_wr_ready,
    input  wire                                     cfg_wr_bank,
    input  wire [             `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [              `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [              `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    input  wire [               `BRN_NUM_LANES-1:0] trig_valid,
    input  wire [                  `BRN_LANE_W-1:0] trig_slot,
    input  wire [                   `BRN_TAG_W-1:0] trig_tag,
    input  wire [               `BRN_NUM_LANES-1:0] pk_valid,
    input  wire [`BRN_NUM_LANES*`BRN_CHANNEL_W-1:0] pk_channel,
    input  wire [    `BRN_NUM_LANES*`BRN_TAG_W-1:0] pk_tag,
    input  wire [ `BRN_NUM_LANES*`BRN_HEIGHT_W-1:0] pk_height,
    input  wire [               `BRN_NUM_LANES-1:0] pk_pileup,
    input  wire [               `BRN_NUM_LANES-1:0] pk_settle,
    output wire                                     m_evt_valid,
    input  wire                                     m_evt_ready,
    output wire [                 `BRN_EVENT_W-1:0] m_evt_data,
    output wire                                     m_fate_valid,
    input  wire                                     m_fate_ready,
    output wire [                  `BRN_FATE_W-1:0] m_fate_data,
    output wire                                     created_valid,
    output wire                                     created_parity,
    output wire                                     created_deadtime,
    output wire [                              1:0] holds_parity,
    input  wire                                     hk_snapshot_pulse,
    output wire [                              4:0] slot_high_water,
    output wire                                     m_log_valid,
    input  wire                                     m_log_ready,
    output wire [             `BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                                     log_drop_pulse,
    output wire                                     init_done,
    // Scrub client and error reports
    input  wire                                     s_scrub_valid,
    output wire                                     s_scrub_ready,
    input  wire [            `BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                                     scrub_rsp_valid,
    output wire                                     scrub_rsp_corrected,
    output wire                                     scrub_rsp_uncorrectable,
    output wire [             `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [             `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire [                              1:0] param_ue
);

  localparam NUM_SLOTS = 16;
  localparam NUM_LANES = `BRN_NUM_LANES;
  localparam NUM_CHANNELS = `BRN_NUM_CHANNELS;
  localparam TIME_W = `BRN_TICK_W;
  localparam TAG_W = `BRN_TAG_W;
  localparam PATTERN_W = `BRN_PATTERN_W;
  localparam HEIGHTS_W = `BRN_NUM_CHANNELS * `BRN_HEIGHT_W;
  localparam WINDOWS_W = 2 * `BRN_NUM_LAYERS * 12;

  // FSM_RECOVER argument: the log source number of this unit, the next free one
  localparam [`BRN_LOG_ARG_W-1:0] UNIT_CODE = `BRN_LOG_SRC_COINC;

  // ---- Tables --------------------------------------------------------------

  wire [       WINDOWS_W-1:0] window_flat;
  wire [                23:0] wmax_flat;
  wire [                 1:0] bank_ue;
  wire                        window_ue_event;
  wire                        rule_ready;
  wire                        rule_rd_en;
  wire [                 2:0] rule_rd_addr;
  wire                        rule_rsp_valid;
  wire [                31:0] rule_rsp_data;
  wire                        rule_rsp_ue;

  wire [`BRN_ERR_COUNT_W-1:0] fn_corrected_next;
  wire [`BRN_ERR_COUNT_W-1:0] fn_uncorrectable_next;

  brn_coinc_tables u_tables (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .rule_ready             (rule_ready),
      .cfg_wr_valid           (cfg_wr_valid),
      .cfg_wr_ready           (cfg_wr_ready),
      .cfg_wr_bank            (cfg_wr_bank),
      .cfg_wr_table           (cfg_wr_table),
      .cfg_wr_addr            (cfg_wr_addr),
      .cfg_wr_data            (cfg_wr_data),
      .window_flat            (window_flat),
      .wmax_flat              (wmax_flat),
      .bank_ue                (bank_ue),
      .window_ue_event        (window_ue_event),
      .rule_rd_en             (rule_rd_en),
      .rule_rd_addr           (rule_rd_addr),
      .rule_rsp_valid         (rule_rsp_valid),
      .rule_rsp_data          (rule_rsp_data),
      .rule_rsp_ue            (rule_rsp_ue),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (s_scrub_ready),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .fn_corrected           (fn_corrected_next),
      .fn_uncorrectable       (fn_uncorrectable_next),
      .param_ue               (param_ue)
  );

  // ---- Slot state buses ----------------------------------------------------

  wire [             NUM_SLOTS-1:0] slot_free;
  wire [             NUM_SLOTS-1:0] slot_open;
  wire [             NUM_SLOTS-1:0] slot_is_event;
  wire [             NUM_SLOTS-1:0] slot_is_fate;
  wire [             NUM_SLOTS-1:0] slot_ready;
  wire [             NUM_SLOTS-1:0] slot_missing;
  wire [             NUM_SLOTS-1:0] slot_bank;
  wire [             NUM_SLOTS-1:0] slot_parity;
  wire [             NUM_SLOTS-1:0] slot_double;
  wire [             NUM_SLOTS-1:0] slot_pileup;
  wire [             NUM_SLOTS-1:0] slot_settle;
  wire [             NUM_SLOTS-1:0] slot_ue;
  wire [             NUM_SLOTS-1:0] slot_recover;
  wire [           2*NUM_SLOTS-1:0] slot_fate_flat;
  wire [      NUM_SLOTS*TIME_W-1:0] slot_t0_flat;
  wire [       NUM_SLOTS*TAG_W-1:0] slot_tag_flat;
  wire [NUM_SLOTS*NUM_CHANNELS-1:0] slot_member_flat;
  wire [   NUM_SLOTS*PATTERN_W-1:0] slot_pattern_flat;
  wire [   NUM_SLOTS*HEIGHTS_W-1:0] slot_heights_flat;
  // verilator lint_off UNUSEDSIGNAL
  wire [   NUM_SLOTS*NUM_LANES-1:0] slot_match_flat;  // read by the bound checker only
  // verilator lint_on UNUSEDSIGNAL
  wire [             NUM_SLOTS-1:0] slot_live = ~slot_free;

  // ---- Trigger match -------------------------------------------------------

  wire [                TIME_W-1:0] tau;
  wire [             NUM_LANES-1:0] p2_valid;
  wire [           `BRN_LANE_W-1:0] p2_slot;
  wire [                 TAG_W-1:0] p2_tag;
  wire [   NUM_SLOTS*NUM_LANES-1:0] p2_hit_flat;
  wire [             NUM_LANES-1:0] p2_tracker_hit;
  wire [             NUM_LANES-1:0] p2_bypass_hit;
  wire                              tracker_open;
  wire [                TIME_W-1:0] tracker_t0;
  wire                              tracker_bank;

  // Event ages stay under 2^14 ticks, so the slots take the low bits only
  wire [               TIME_W-1:14] unused_tau_high = tau[TIME_W-1:14];

  brn_coinc_match #(
      .INGRESS_LATENCY(INGRESS_LATENCY),
      .NUM_SLOTS      (NUM_SLOTS)
  ) u_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .local_tick    (local_tick),
      .trig_valid    (trig_valid),
      .trig_slot     (trig_slot),
      .trig_tag      (trig_tag),
      .window_flat   (window_flat),
      .slot_open     (slot_open),
      .slot_t0_flat  (slot_t0_flat),
      .slot_bank     (slot_bank),
      .tracker_open  (tracker_open),
      .tracker_t0    (tracker_t0),
      .tracker_bank  (tracker_bank),
      .tau           (tau),
      .p2_valid      (p2_valid),
      .p2_slot       (p2_slot),
      .p2_tag        (p2_tag),
      .p2_hit_flat   (p2_hit_flat),
      .p2_tracker_hit(p2_tracker_hit),
      .p2_bypass_hit (p2_bypass_hit)
  );

  // ---- Select and allocation -----------------------------------------------

  wire [NUM_SLOTS*NUM_LANES-1:0] join_flat;
  wire [          NUM_SLOTS-1:0] alloc_onehot;
  wire [          NUM_LANES-1:0] open_lanes;
  wire [          NUM_LANES-1:0] tracker_join;
  wire                           tracker_open_now;
  wire [NUM_SLOTS*NUM_SLOTS-1:0] older_flat;

  brn_coinc_alloc #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .p2_valid        (p2_valid),
      .p2_hit_flat     (p2_hit_flat),
      .p2_tracker_hit  (p2_tracker_hit),
      .p2_bypass_hit   (p2_bypass_hit),
      .slot_open       (slot_open),
      .slot_free       (slot_free),
      .slot_live       (slot_live),
      .tracker_open    (tracker_open),
      .tracker_free    (!tracker_open),
      .join_flat       (join_flat),
      .alloc_onehot    (alloc_onehot),
      .open_lanes      (open_lanes),
      .tracker_join    (tracker_join),
      .tracker_open_now(tracker_open_now),
      .older_flat      (older_flat)
  );

  // ---- Shaper results ------------------------------------------------------

  wire [              NUM_LANES-1:0] result_valid;
  wire [  NUM_LANES*`BRN_LANE_W-1:0] result_index;
  wire [       NUM_LANES*TIME_W-1:0] result_time;
  wire [           NUM_LANES*20-1:0] result_high_prev;
  wire [NUM_LANES*`BRN_HEIGHT_W-1:0] result_height;
  wire [              NUM_LANES-1:0] result_pileup;
  wire [              NUM_LANES-1:0] result_settle;

  brn_coinc_result u_result (
      .clk             (clk),
      .rst_n           (rst_n),
      .pk_valid        (pk_valid),
      .pk_channel      (pk_channel),
      .pk_tag          (pk_tag),
      .pk_height       (pk_height),
      .pk_pileup       (pk_pileup),
      .pk_settle       (pk_settle),
      .result_valid    (result_valid),
      .result_index    (result_index),
      .result_time     (result_time),
      .result_high_prev(result_high_prev),
      .result_height   (result_height),
      .result_pileup   (result_pileup),
      .result_settle   (result_settle)
  );

  // ---- Assembly slots ------------------------------------------------------

  wire [NUM_SLOTS-1:0] close_issue;
  wire [NUM_SLOTS-1:0] decide;
  wire                 decide_event;
  wire [          1:0] decide_fate;
  wire [NUM_SLOTS-1:0] slot_taken;

  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
      wire [NUM_LANES-1:0] join_lanes;
      wire [    TAG_W-1:0] tag;
      wire                 double_hit;
      wire                 pileup;

      assign join_lanes = {
        join_flat[3*NUM_SLOTS+slot],
        join_flat[2*NUM_SLOTS+slot],
        join_flat[1*NUM_SLOTS+slot],
        join_flat[0*NUM_SLOTS+slot]
      };

      brn_coinc_slot u_slot (
          .clk         (clk),
          .rst_n       (rst_n),
          .alloc       (alloc_onehot[slot]),
          .open_lanes  (open_lanes),
          .join_lanes  (join_lanes),
          .group_slot  (p2_slot),
          .group_tag   (p2_tag),
          .bank_ue     (bank_ue),
          .wmax_flat   (wmax_flat),
          .tau         (tau[13:0]),
          .pk_valid    (result_valid),
          .pk_index    (result_index),
          .pk_time     (result_time),
          .pk_high_prev(result_high_prev),
          .pk_height   (result_height),
          .pk_pileup   (result_pileup),
          .pk_settle   (result_settle),
          .close_issue (close_issue[slot]),
          .decide      (decide[slot]),
          .decide_event(decide_event),
          .decide_fate (decide_fate),
          .taken       (slot_taken[slot]),
          .is_free     (slot_free[slot]),
          .is_open     (slot_open[slot]),
          .is_event    (slot_is_event[slot]),
          .is_fate     (slot_is_fate[slot]),
          .close_ready (slot_ready[slot]),
          .missing     (slot_missing[slot]),
          .tag         (tag),
          .member      (slot_member_flat[slot*NUM_CHANNELS+:NUM_CHANNELS]),
          .pattern     (slot_pattern_flat[slot*PATTERN_W+:PATTERN_W]),
          .double_hit  (double_hit),
          .pileup      (pileup),
          .settle      (slot_settle[slot]),
          .table_ue    (slot_ue[slot]),
          .fate        (slot_fate_flat[2*slot+:2]),
          .heights     (slot_heights_flat[slot*HEIGHTS_W+:HEIGHTS_W]),
          .match_lanes (slot_match_flat[slot*NUM_LANES+:NUM_LANES]),
          .recover     (slot_recover[slot])
      );

      assign slot_tag_flat[slot*TAG_W+:TAG_W] = tag;
      assign slot_t0_flat[slot*TIME_W+:TIME_W] = tag[`BRN_TAG_TIME];
      assign slot_bank[slot] = tag[`BRN_TAG_BANK];
      assign slot_parity[slot] = tag[`BRN_TAG_PARITY];
      assign slot_double[slot] = double_hit;
      assign slot_pileup[slot] = pileup || double_hit;
    end
  endgenerate

  // ---- Overflow tracker ----------------------------------------------------

  wire                 record_valid;
  wire [PATTERN_W-1:0] record_pattern;
  wire                 record_bank;
  wire                 record_parity;
  wire                 record_ue;
  wire                 record_take;
  wire [          1:0] tracker_holds;

  brn_coinc_tracker u_tracker (
      .clk           (clk),
      .rst_n         (rst_n),
      .open_now      (tracker_open_now),
      .open_lanes    (open_lanes),
      .join_lanes    (tracker_join),
      .group_slot    (p2_slot),
      .group_tag     (p2_tag),
      .bank_ue       (bank_ue),
      .wmax_flat     (wmax_flat),
      .tau           (tau[13:0]),
      .record_take   (record_take),
      .tracker_open  (tracker_open),
      .tracker_t0    (tracker_t0),
      .tracker_bank  (tracker_bank),
      .record_valid  (record_valid),
      .record_pattern(record_pattern),
      .record_bank   (record_bank),
      .record_parity (record_parity),
      .record_ue     (record_ue),
      .holds         (tracker_holds)
  );

  // ---- Close pipeline ------------------------------------------------------

  wire       reload_room;
  wire [1:0] reload_add;
  wire [7:0] reload_count_flat;
  wire [1:0] close_holds;
  wire       rule_ue_event;

  brn_coinc_close #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_close (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_ready       (slot_ready),
      .slot_pattern_flat(slot_pattern_flat),
      .slot_bank        (slot_bank),
      .slot_parity      (slot_parity),
      .slot_settle      (slot_settle),
      .slot_pileup      (slot_pileup),
      .slot_ue          (slot_ue),
      .slot_missing     (slot_missing),
      .older_flat       (older_flat),
      .record_valid     (record_valid),
      .record_pattern   (record_pattern),
      .record_bank      (record_bank),
      .record_parity    (record_parity),
      .record_ue        (record_ue),
      .record_take      (record_take),
      .reload_room      (reload_room),
      .bank_usable      (bank_usable),
      .rule_ready       (rule_ready),
      .rule_rd_en       (rule_rd_en),
      .rule_rd_addr     (rule_rd_addr),
      .rule_rsp_valid   (rule_rsp_valid),
      .rule_rsp_data    (rule_rsp_data),
      .rule_rsp_ue      (rule_rsp_ue),
      .close_issue      (close_issue),
      .decide           (decide),
      .decide_event     (decide_event),
      .decide_fate      (decide_fate),
      .reload_add       (reload_add),
      .created_valid    (created_valid),
      .created_parity   (created_parity),
      .created_deadtime (created_deadtime),
      .rule_ue_event    (rule_ue_event),
      .holds            (close_holds)
  );

  // ---- Outputs -------------------------------------------------------------

  brn_coinc_out #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_is_event    (slot_is_event),
      .slot_is_fate     (slot_is_fate),
      .slot_fate_flat   (slot_fate_flat),
      .slot_tag_flat    (slot_tag_flat),
      .slot_member_flat (slot_member_flat),
      .slot_pattern_flat(slot_pattern_flat),
      .slot_heights_flat(slot_heights_flat),
      .slot_double      (slot_double),
      .older_flat       (older_flat),
      .reload_add       (reload_add),
      .reload_room      (reload_room),
      .reload_count_flat(reload_count_flat),
      .m_evt_valid      (m_evt_valid),
      .m_evt_ready      (m_evt_ready),
      .m_evt_data       (m_evt_data),
      .m_fate_valid     (m_fate_valid),
      .m_fate_ready     (m_fate_ready),
      .m_fate_data      (m_fate_data),
      .slot_taken       (slot_taken)
  );

  // ---- Parity held ---------------------------------------------------------

  assign holds_parity[0] = (|(slot_live & ~slot_parity)) || tracker_holds[0] ||
      close_holds[0] || (|reload_count_flat[3:0]);
  assign holds_parity[1] = (|(slot_live & slot_parity)) || tracker_holds[1] ||
      close_holds[1] || (|reload_count_flat[7:4]);

  // ---- Event log -----------------------------------------------------------

  localparam DROP_W = 6;

  // One entry waits at the port; entries that find it taken are dropped
  wire                        recover_event = |slot_recover;
  wire [                 2:0] log_request = {recover_event, rule_ue_event, window_ue_event};
  wire                        log_free = !m_log_valid || m_log_ready;
  reg                         log_valid_reg;
  reg  [`BRN_LOG_W_ENTRY-1:0] log_data_reg;
  reg  [`BRN_LOG_W_ENTRY-1:0] log_entry;

  always @* begin
    if (recover_event) log_entry = {`BRN_EV_FSM_RECOVER, UNIT_CODE};
    else if (rule_ue_event) log_entry = {`BRN_EV_TABLE_UE, 20'd0, `BRN_TABLE_RULE};
    else log_entry = {`BRN_EV_TABLE_UE, 20'd0, `BRN_TABLE_WINDOW};
  end

  // Every recovering slot raises an FSM_RECOVER entry of its own. Those of one tick are
  // identical, so at most one is kept and the others are counted as dropped.
  reg     [4:0] log_count;
  integer       recover_index;

  always @* begin
    log_count = {4'd0, rule_ue_event} + {4'd0, window_ue_event};
    for (recover_index = 0; recover_index < NUM_SLOTS; recover_index = recover_index + 1)
    log_count = log_count + {4'd0, slot_recover[recover_index]};
  end

  // Losses of one tick wait in a count and leave as one drop pulse a tick
  wire [4:0] log_lost = (log_free && (|log_request)) ? log_count - 5'd1 : log_count;

  brn_log_drop #(
      .COUNT_W(DROP_W),
      .LOST_W (5)
  ) u_log_drop (
      .clk           (clk),
      .rst_n         (rst_n),
      .lost          (log_lost),
      .log_drop_pulse(log_drop_pulse)
  );

  always @(posedge clk) begin
    if (!rst_n) log_valid_reg <= 1'b0;
    else if (log_free) log_valid_reg <= |log_request;
  end

  always @(posedge clk) begin
    if (log_free && (|log_request)) log_data_reg <= log_entry;
  end

  assign m_log_valid = log_valid_reg;
  assign m_log_data  = log_data_reg;


  // ---- Slot high-water mark -----------------------------------------------------------

  reg     [4:0] slots_busy;
  reg     [4:0] slot_high_reg;
  integer       busy_index;

  always @* begin
    slots_busy = 5'd0;
    for (busy_index = 0; busy_index < NUM_SLOTS; busy_index = busy_index + 1)
    slots_busy = slots_busy + {4'd0, slot_live[busy_index]};
  end

  always @(posedge clk) begin
    if (!rst_n) slot_high_reg <= 5'd0;
    else if (hk_snapshot_pulse || slots_busy > slot_high_reg) slot_high_reg <= slots_busy;
  end

  assign slot_high_water = slot_high_reg;

  // ---- Functional error report ---------------------------------------------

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
