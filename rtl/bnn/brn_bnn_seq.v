// ============================================================================
// brn_bnn_seq.v : event staging, row sequencer and event completion
// ============================================================================

`include "brn_defs.vh"

module brn_bnn_seq #(
    parameter META_W = `BRN_NUM_CHANNELS + 2 + `BRN_RAW_W + `BRN_TAG_W
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           queue_empty,
    output wire                           queue_pop,
    input  wire                           queue_rsp_valid,
    input  wire [     `BRN_FEATURE_W-1:0] queue_rsp_features,
    input  wire [             META_W-1:0] queue_rsp_meta,
    input  wire                           queue_rsp_features_ue,
    input  wire                           queue_rsp_meta_ue,
    input  wire [                  4-1:0] queue_rsp_entry,
    input  wire [                  2-1:0] queue_rsp_bank_parity,
    output wire                           class_rd_en,
    output wire                           class_rd_bank,
    input  wire                           class_rsp_valid,
    input  wire [                 16-1:0] class_rsp_margin,
    input  wire                           class_rsp_enable,
    input  wire                           class_rsp_anom_enable,
    input  wire [ `BRN_ANOM_THRESH_W-1:0] class_rsp_anom_thresh,
    input  wire                           class_rsp_ue,
    input  wire [                  2-1:0] bank_start_ok,
    input  wire [                  2-1:0] bank_paused,
    output wire                           net_read_valid,
    input  wire                           net_read_ready,
    output wire [`BRN_NET_ROW_ADDR_W-1:0] net_read_addr,
    output wire                           dp_issue,
    output wire [                  8-1:0] dp_issue_row,
    output wire                           dp_issue_event,
    output wire                           dp_load_features,
    output wire [     `BRN_FEATURE_W-1:0] dp_features,
    input  wire                           dp_ram_stage_valid,
    input  wire                           dp_code_stage_valid,
    input  wire                           dp_ue_valid,
    input  wire [                  8-1:0] dp_ue_row,
    input  wire                           dp_ue_event,
    input  wire                           final_valid,
    input  wire                           final_event,
    input  wire [       `BRN_CLASS_W-1:0] final_class,
    input  wire [       `BRN_SCORE_W-1:0] final_best,
    input  wire [       `BRN_SCORE_W-1:0] final_second,
    output wire                           final_take,
    output wire                           done_valid,
    input  wire                           done_ready,
    output wire [    `BRN_BNN_FATE_W-1:0] done_fate,
    output wire                           done_has_class,
    output wire [    `BRN_CLS_LINK_W-1:0] done_class_data,
    output wire                           weight_ue_valid,
    output wire [`BRN_NET_ROW_ADDR_W-1:0] weight_ue_addr,
    output wire                           table_ue_valid,
    output wire [     `BRN_LOG_ARG_W-1:0] table_ue_arg,
    output wire                           table_ue_config,
    output wire                           table_ue_bank,
    output wire                           queue_ue_valid,
    output wire [                  4-1:0] queue_ue_entry,
    output wire                           recover_valid,
    // Anomaly link
    output wire                           m_anom_start_valid,
    input  wire                           m_anom_start_ready,
    output wire [  `BRN_ANOM_START_W-1:0] m_anom_start_data,
    input  wire                           s_anom_result_valid,
    output wire                           s_anom_result_ready,
    input  wire [ `BRN_ANOM_RESULT_W-1:0] s_anom_result_data,
    output wire                           anom_cancel_valid,
    output wire [   `BRN_ANOM_PASS_W-1:0] anom_cancel_pass,
    output wire                           anom_refused_valid,
    output wire                           anom_missed_valid,
    output wire [   `BRN_ANOM_PASS_W-1:0] anom_missed_pass,
    output wire                           busy
);

  // ---- Fields ----------------------------------------------------------------

  localparam TAG_W = `BRN_TAG_W;
  localparam RAW_W = `BRN_RAW_W;
  localparam SCORE_W = `BRN_SCORE_W;
  localparam MARGIN_W = 16;
  localparam CHANNELS = `BRN_NUM_CHANNELS;
  localparam PASS_W = `BRN_ANOM_PASS_W;
  localparam THRESH_W = `BRN_ANOM_THRESH_W;
  localparam ANOM_SCORE_W = `BRN_ANOM_SCORE_W;
  localparam [5:0] CNT_AMBIGUOUS = `BRN_CNT_AMBIGUOUS;
  localparam [5:0] CNT_RELOAD = `BRN_CNT_RELOAD;
  localparam [7:0] LAYER2_FIRST = {`BRN_L2_FIRST_ROW};
  localparam [7:0] LAYER3_FIRST = {`BRN_L3_FIRST_ROW};
  localparam [7:0] LAST_ROW = 8'd135;
  localparam [`BRN_LOG_ARG_W-1:0] ARG_GAIN = 24'd4;
  localparam [`BRN_LOG_ARG_W-1:0] ARG_THERMO = 24'd5;
  localparam [`BRN_LOG_ARG_W-1:0] ARG_CLASSIFIER = 24'd6;
  localparam FINISH_WAIT_W = 8;
  localparam [FINISH_WAIT_W-1:0] FINISH_LIMIT = 8'd255;
  localparam [1:0] FETCH_LIMIT = 2'd3;

  // Queue meta word {active[15:0], table_ue[1:0], raw, tag}. A failed meta word leaves only
  // the bank and parity kept beside it, and no table flag.
  wire [TAG_W-1:0] rsp_tag = queue_rsp_meta_ue ?
      {queue_rsp_bank_parity, queue_rsp_meta[`BRN_TAG_TIME]} : queue_rsp_meta[TAG_W-1:0];
  wire [1:0] rsp_table_ue = queue_rsp_meta_ue ? 2'b00 : queue_rsp_meta[TAG_W+RAW_W+:2];
  wire [CHANNELS-1:0] rsp_active = queue_rsp_meta[TAG_W+RAW_W+2+:CHANNELS];
  wire rsp_bank = rsp_tag[`BRN_TAG_BANK];

  // ---- Staging -----------------------------------------------------------------

  localparam [1:0] FETCH_EMPTY = 2'd0;
  localparam [1:0] FETCH_QUEUE = 2'd1;
  localparam [1:0] FETCH_TABLE = 2'd2;
  localparam [1:0] FETCH_FULL = 2'd3;

  reg [1:0] fetch_state_reg;
  reg [1:0] fetch_state_next;
  reg [`BRN_FEATURE_W-1:0] staged_features_reg;
  reg [META_W-1:0] staged_meta_reg;
  reg staged_queue_ue_reg;
  reg [3:0] staged_entry_reg;
  reg [MARGIN_W-1:0] staged_margin_reg;
  reg staged_enable_reg;
  reg staged_anom_enable_reg;
  reg [THRESH_W-1:0] staged_anom_thresh_reg;
  reg staged_class_ue_reg;

  wire [TAG_W-1:0] staged_tag = staged_meta_reg[TAG_W-1:0];
  wire [RAW_W-1:0] staged_raw = staged_meta_reg[TAG_W+:RAW_W];
  wire [1:0] staged_table_ue = staged_meta_reg[TAG_W+RAW_W+:2];
  wire [CHANNELS-1:0] staged_active = staged_meta_reg[TAG_W+RAW_W+2+:CHANNELS];
  wire staged_bank = staged_tag[`BRN_TAG_BANK];
  wire fetch_full = (fetch_state_reg == FETCH_FULL);

  // Events that cannot run end as reload pause without a pass
  wire staged_reject = !bank_start_ok[staged_bank] || !staged_enable_reg || staged_class_ue_reg ||
      (staged_table_ue != 2'b00) || staged_queue_ue_reg;
  wire staged_waits = bank_paused[staged_bank];

  // Queue and table reads
  assign queue_pop     = (fetch_state_reg == FETCH_EMPTY) && !queue_empty;
  assign class_rd_en   = (fetch_state_reg == FETCH_QUEUE) && queue_rsp_valid;
  assign class_rd_bank = rsp_bank;

  always @(posedge clk) begin
    if (fetch_state_reg == FETCH_QUEUE && queue_rsp_valid) begin
      staged_features_reg <= queue_rsp_features;
      staged_meta_reg     <= {rsp_active, rsp_table_ue, queue_rsp_meta[TAG_W+:RAW_W], rsp_tag};
      staged_queue_ue_reg <= queue_rsp_features_ue || queue_rsp_meta_ue;
      staged_entry_reg    <= queue_rsp_entry;
    end
  end

  always @(posedge clk) begin
    if (fetch_state_reg == FETCH_TABLE && class_rsp_valid) begin
      staged_margin_reg      <= class_rsp_margin;
      staged_enable_reg      <= class_rsp_enable;
      staged_anom_enable_reg <= class_rsp_anom_enable;
      staged_anom_thresh_reg <= class_rsp_anom_thresh;
      staged_class_ue_reg    <= class_rsp_ue;
    end
  end

  // ---- Pass sequencer ------------------------------------------------------------

  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_ISSUE = 2'd1;
  localparam [1:0] SEQ_DRAIN = 2'd2;

  reg [1:0] seq_state_reg;
  reg [1:0] seq_state_next;
  reg [7:0] issue_row_reg;
  reg [7:0] issue_row_next;
  reg active_event_reg;
  reg active_failed_reg;
  reg active_failed_next;
  reg [TAG_W-1:0] active_tag_reg;
  reg [RAW_W-1:0] active_raw_reg;
  reg [MARGIN_W-1:0] active_margin_reg;
  reg active_anom_reg;
  reg [PASS_W-1:0] active_pass_reg;

  reg finish_valid_reg;
  reg finish_valid_next;
  reg finish_event_reg;
  reg finish_failed_reg;
  reg [TAG_W-1:0] finish_tag_reg;
  reg [RAW_W-1:0] finish_raw_reg;
  reg [MARGIN_W-1:0] finish_margin_reg;
  reg finish_anom_reg;
  reg [PASS_W-1:0] finish_pass_reg;
  reg finish_flag_reg;
  reg [ANOM_SCORE_W-1:0] finish_score_reg;
  reg finish_anom_ue_reg;

  wire active_bank = active_tag_reg[`BRN_TAG_BANK];
  wire seq_issue = (seq_state_reg == SEQ_ISSUE);
  wire seq_drain = (seq_state_reg == SEQ_DRAIN);
  wire seq_illegal = (seq_state_reg != SEQ_IDLE) && !seq_issue && !seq_drain;
  wire rows_in_flight = dp_ram_stage_valid || dp_code_stage_valid;
  wire active_ue = (seq_issue || seq_drain) && dp_ue_valid && (dp_ue_event == active_event_reg);

  // The first row of a layer waits until the last row of the layer before is decoded
  wire layer_start = (issue_row_reg == LAYER2_FIRST) || (issue_row_reg == LAYER3_FIRST);
  wire boundary_ok = !layer_start || !rows_in_flight;

  // The class rows start only when the argmax of the previous event has been handed on
  wire scores_ok = (issue_row_reg != LAYER3_FIRST) || !finish_valid_reg;

  assign net_read_valid = seq_issue && boundary_ok && scores_ok && !active_ue;
  assign net_read_addr  = {active_bank, issue_row_reg};

  wire row_issue = net_read_valid && net_read_ready;
  wire handoff = seq_drain && !rows_in_flight && !active_ue && !finish_valid_reg;
  wire active_free = (seq_state_reg == SEQ_IDLE) || handoff;
  wire start = fetch_full && !staged_reject && !staged_waits && active_free;

  assign dp_issue         = row_issue;
  assign dp_issue_row     = issue_row_reg;
  assign dp_issue_event   = active_event_reg;
  assign dp_load_features = start;
  assign dp_features      = staged_features_reg;

  // Row sequencer
  always @* begin
    seq_state_next     = seq_state_reg;
    issue_row_next     = issue_row_reg;
    active_failed_next = active_failed_reg;

    case (seq_state_reg)
      SEQ_ISSUE: begin
        if (active_ue) begin
          active_failed_next = 1'b1;
          seq_state_next     = SEQ_DRAIN;
        end else if (row_issue) begin
          issue_row_next = issue_row_reg + 1'b1;
          if (issue_row_reg == LAST_ROW) seq_state_next = SEQ_DRAIN;
        end
      end
      SEQ_DRAIN: begin
        if (active_ue) active_failed_next = 1'b1;
        else if (handoff) seq_state_next = SEQ_IDLE;
      end
      SEQ_IDLE: begin
      end
      default: seq_state_next = SEQ_IDLE;
    endcase

    if (start) begin
      seq_state_next     = SEQ_ISSUE;
      issue_row_next     = 8'd0;
      active_failed_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_state_reg     <= SEQ_IDLE;
      issue_row_reg     <= 8'd0;
      active_event_reg  <= 1'b0;
      active_failed_reg <= 1'b0;
    end else begin
      seq_state_reg     <= seq_state_next;
      issue_row_reg     <= issue_row_next;
      active_failed_reg <= active_failed_next;
      if (start) active_event_reg <= !active_event_reg;
    end
  end

  // Event in its pass
  always @(posedge clk) begin
    if (start) begin
      active_tag_reg    <= staged_tag;
      active_raw_reg    <= staged_raw;
      active_margin_reg <= staged_margin_reg;
    end
  end

  assign weight_ue_valid = active_ue;
  assign weight_ue_addr  = {active_bank, dp_ue_row};

  // ---- Anomaly start -------------------------------------------------------------

  // A feature bit is left out of the score when a channel that forces or shifts it is masked
  wire energy0_care = &staged_active[5:0];
  wire energy1_care = &staged_active[11:6];
  wire energy2_care = staged_active[12];
  wire energy3_care = staged_active[13];
  wire energy4_care = &staged_active[11:0];
  wire energy5_care = &staged_active[13:0];
  wire [`BRN_FEATURE_W-1:0] care_mask = {
    staged_active[15:14],
    staged_active[11:0],
    {19{energy5_care}},
    {19{energy4_care}},
    {19{energy3_care}},
    {19{energy2_care}},
    {19{energy1_care}},
    {19{energy0_care}}
  };

  reg [PASS_W-1:0] pass_count_reg;

  // Offered in the pass start tick only, so the classifier never waits for the anomaly unit
  assign m_anom_start_valid = start && staged_anom_enable_reg;
  assign m_anom_start_data = {
    staged_anom_thresh_reg, pass_count_reg, staged_bank, care_mask, staged_features_reg
  };

  wire anom_started = m_anom_start_valid && m_anom_start_ready;

  assign anom_refused_valid = m_anom_start_valid && !m_anom_start_ready;

  always @(posedge clk) begin
    if (!rst_n) pass_count_reg <= {PASS_W{1'b0}};
    else if (anom_started) pass_count_reg <= pass_count_reg + 1'b1;
  end

  // An event that ends early cancels its anomaly pass, which then makes no result. A
  // result already held needs no cancel, because the anomaly unit has let it go.
  wire result_kept;
  wire active_ends = active_anom_reg && ((active_ue && !active_failed_reg) || seq_illegal);
  wire active_cancel = active_ends && !result_kept;

  always @(posedge clk) begin
    if (!rst_n) active_anom_reg <= 1'b0;
    else if (start) active_anom_reg <= anom_started;
    else if (handoff || active_ends) active_anom_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (start) active_pass_reg <= pass_count_reg;
  end

  // ---- Completion ------------------------------------------------------------------

  wire final_match = final_valid && finish_valid_reg && !finish_failed_reg &&
      (final_event == finish_event_reg);
  wire finish_offer = finish_valid_reg && (finish_failed_reg || final_match);
  wire skip_offer = fetch_full && staged_reject && !finish_offer;
  wire finish_done = finish_offer && done_ready;
  wire skip_done = skip_offer && done_ready;

  // A result of an event that was lost in a recovery matches no finish entry
  assign final_take = final_valid && (!final_match || finish_done);

  always @* begin
    finish_valid_next = finish_valid_reg;
    if (finish_done) finish_valid_next = 1'b0;
    if (handoff) finish_valid_next = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) finish_valid_reg <= 1'b0;
    else finish_valid_reg <= finish_valid_next;
  end

  // The argmax answers within a few ticks of the handoff. A result lost to an upset,
  // or an event number upset on either side, would hold the finish entry and every
  // later event, so an entry that waits FINISH_LIMIT ticks ends as reload pause.
  reg  [FINISH_WAIT_W-1:0] finish_wait_reg;
  wire                     finish_waiting = finish_valid_reg && !finish_failed_reg && !final_match;
  wire                     finish_timeout = finish_waiting && (finish_wait_reg == FINISH_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) finish_wait_reg <= {FINISH_WAIT_W{1'b0}};
    else if (handoff || !finish_waiting) finish_wait_reg <= {FINISH_WAIT_W{1'b0}};
    else finish_wait_reg <= finish_wait_reg + 1'b1;
  end

  // Event finishing its argmax
  always @(posedge clk) begin
    if (handoff) begin
      finish_event_reg  <= active_event_reg;
      finish_failed_reg <= active_failed_reg;
      finish_tag_reg    <= active_tag_reg;
      finish_raw_reg    <= active_raw_reg;
      finish_margin_reg <= active_margin_reg;
      finish_pass_reg   <= active_pass_reg;
    end else if (finish_timeout) begin
      finish_failed_reg <= 1'b1;
    end
  end

  // ---- Anomaly result ----------------------------------------------------------------

  // The head result is taken into one register whenever that register is free, so the
  // ready leaves registers only. The result of the event in its pass waits there, the
  // finishing event uses its own from the tick after the handoff until the fate is
  // handed on, and any other result is dropped in the tick after it is taken.
  reg result_held_reg;
  reg [`BRN_ANOM_RESULT_W-1:0] result_data_reg;

  wire [PASS_W-1:0] result_pass = result_data_reg[PASS_W-1:0];
  wire [ANOM_SCORE_W-1:0] result_score = result_data_reg[PASS_W+:ANOM_SCORE_W];
  wire result_flag = result_data_reg[PASS_W+ANOM_SCORE_W];
  wire result_ue = result_data_reg[PASS_W+ANOM_SCORE_W+1];

  wire anom_window = finish_valid_reg && finish_anom_reg && !finish_failed_reg;
  wire result_used = result_held_reg && anom_window && (result_pass == finish_pass_reg);
  assign result_kept = result_held_reg && !result_used && active_anom_reg &&
      (result_pass == active_pass_reg);
  // No result is taken while a time-out cancel is decided or held back, so a pass never
  // ends both by its result and by a cancel sent after that result was taken
  wire cancel_block;
  wire result_take = s_anom_result_valid && !result_kept && !cancel_block;

  assign s_anom_result_ready = !result_kept && !cancel_block;

  always @(posedge clk) begin
    if (!rst_n) result_held_reg <= 1'b0;
    else result_held_reg <= result_take || result_kept;
  end

  always @(posedge clk) begin
    if (result_take) result_data_reg <= s_anom_result_data;
  end

  // A result used in the hand-on tick goes straight into the record
  wire anom_flag = result_used ? result_flag : finish_flag_reg;
  wire [ANOM_SCORE_W-1:0] anom_score = result_used ? result_score : finish_score_reg;
  wire anom_ue = result_used ? result_ue : finish_anom_ue_reg;

  always @(posedge clk) begin
    if (!rst_n) finish_anom_reg <= 1'b0;
    else if (handoff) finish_anom_reg <= active_anom_reg;
    else if (result_used || finish_timeout || finish_done) finish_anom_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (handoff) begin
      finish_flag_reg    <= 1'b0;
      finish_score_reg   <= {ANOM_SCORE_W{1'b0}};
      finish_anom_ue_reg <= 1'b0;
    end else if (result_used) begin
      finish_flag_reg    <= result_flag;
      finish_score_reg   <= result_score;
      finish_anom_ue_reg <= result_ue;
    end
  end

  // A missing result leaves the event without the flag
  assign anom_missed_valid = finish_done && anom_window && !result_used;
  assign anom_missed_pass  = finish_pass_reg;

  // ---- Anomaly cancel -------------------------------------------------------------

  // A finish time-out that meets a cancel of the event in its pass goes out a tick later
  wire finish_cancel = finish_timeout && finish_anom_reg && !result_used;
  reg cancel_held_reg;
  reg [PASS_W-1:0] cancel_held_pass_reg;
  wire cancel_hold = active_cancel && (finish_cancel || cancel_held_reg);

  always @(posedge clk) begin
    if (!rst_n) cancel_held_reg <= 1'b0;
    else cancel_held_reg <= cancel_hold;
  end

  always @(posedge clk) begin
    if (cancel_hold)
      cancel_held_pass_reg <= cancel_held_reg ? cancel_held_pass_reg : finish_pass_reg;
  end

  assign cancel_block = finish_cancel || cancel_held_reg;

  assign anom_cancel_valid = active_cancel || finish_cancel || cancel_held_reg;
  assign anom_cancel_pass = active_cancel ? active_pass_reg :
      cancel_held_reg ? cancel_held_pass_reg : finish_pass_reg;

  // Scores lie within 17 bits, so the 19-bit difference never wraps
  wire [SCORE_W:0] score_gap = {final_best[SCORE_W-1], final_best} -
      {final_second[SCORE_W-1], final_second};
  wire ambiguous = (score_gap < {{(SCORE_W + 1 - MARGIN_W) {1'b0}}, finish_margin_reg});

  wire done_parity = finish_offer ? finish_tag_reg[`BRN_TAG_PARITY] : staged_tag[`BRN_TAG_PARITY];
  wire finish_reload = finish_failed_reg || anom_ue;
  wire [5:0] finish_counter = finish_reload ? CNT_RELOAD : ambiguous ? CNT_AMBIGUOUS :
      {1'b0, final_class};
  wire anomalous = done_has_class && anom_flag;

  // Result offer
  assign done_valid = finish_offer || skip_offer;
  assign done_fate = {anomalous, done_parity, finish_offer ? finish_counter : CNT_RELOAD};
  assign done_has_class = finish_offer && !finish_reload;
  assign done_class_data = {
    anomalous,
    anom_score,
    finish_raw_reg,
    final_second,
    final_best,
    final_class,
    ambiguous,
    finish_tag_reg
  };

  // ---- Staging state ----------------------------------------------------------------

  // Each read answers two ticks after it is made. A response lost to an upset, or a
  // state upset into a read that was never made, would wait for good, so a read
  // state left without a response for FETCH_LIMIT ticks goes back to empty.
  reg  [1:0] fetch_wait_reg;
  wire       fetch_reading = (fetch_state_reg == FETCH_QUEUE) || (fetch_state_reg == FETCH_TABLE);
  wire       fetch_timeout = fetch_reading && (fetch_wait_reg == FETCH_LIMIT);

  always @* begin
    fetch_state_next = fetch_state_reg;
    case (fetch_state_reg)
      FETCH_EMPTY: if (!queue_empty) fetch_state_next = FETCH_QUEUE;
      FETCH_QUEUE: if (queue_rsp_valid) fetch_state_next = FETCH_TABLE;
      FETCH_TABLE: if (class_rsp_valid) fetch_state_next = FETCH_FULL;
      default: if (start || skip_done) fetch_state_next = FETCH_EMPTY;
    endcase
    if (fetch_timeout) fetch_state_next = FETCH_EMPTY;
  end

  always @(posedge clk) begin
    if (!rst_n) fetch_state_reg <= FETCH_EMPTY;
    else fetch_state_reg <= fetch_state_next;
  end

  always @(posedge clk) begin
    if (!rst_n) fetch_wait_reg <= 2'd0;
    else if (fetch_state_next != fetch_state_reg) fetch_wait_reg <= 2'd0;
    else if (fetch_reading) fetch_wait_reg <= fetch_wait_reg + 2'd1;
  end

  // ---- Table errors -------------------------------------------------------------------

  reg [`BRN_LOG_ARG_W-1:0] skip_arg;

  always @* begin
    if (staged_table_ue[0]) skip_arg = ARG_GAIN;
    else if (staged_table_ue[1]) skip_arg = ARG_THERMO;
    else skip_arg = ARG_CLASSIFIER;
  end

  // A failed queue word is logged alone, whatever its garbled table flags say
  wire skip_logs = (staged_table_ue != 2'b00) || staged_class_ue_reg;

  assign table_ue_valid = skip_done && skip_logs && !staged_queue_ue_reg;
  assign table_ue_arg = skip_arg;
  assign table_ue_config = !staged_queue_ue_reg;
  assign table_ue_bank = staged_bank;
  assign queue_ue_valid = skip_done && staged_queue_ue_reg;
  assign queue_ue_entry = staged_entry_reg;

  assign recover_valid = seq_illegal || fetch_timeout || finish_timeout;

  assign busy = (fetch_state_reg != FETCH_EMPTY) || (seq_state_reg != SEQ_IDLE) || finish_valid_reg ||
      cancel_held_reg || result_held_reg;

endmodule
