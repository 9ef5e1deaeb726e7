// ============================================================================
// brn_hist.v : ping-pong fate and rate counters in ECC SRAM
// ============================================================================

`include "brn_defs.vh"

module brn_hist (
    input  wire                         clk_free,
    input  wire                         rst_n,
    input  wire                         gate_request,
    output wire                         init_done,
    output wire                         busy,
    input  wire                         boundary_pulse,
    input  wire                         cur_parity,
    input  wire [   `BRN_NUM_LANES-1:0] trig_valid,
    input  wire [      `BRN_LANE_W-1:0] trig_slot,
    input  wire [       `BRN_TAG_W-1:0] trig_tag,
    input  wire                         created_valid,
    input  wire                         created_parity,
    input  wire                         created_deadtime,
    input  wire [                  1:0] holds_parity,
    input  wire                         raw_cnt_valid,
    input  wire                         raw_cnt_parity,
    input  wire                         raw_cnt_sent,
    input  wire [                  1:0] raw_holds_parity,
    input  wire                         s_coinc_fate_valid,
    output wire                         s_coinc_fate_ready,
    input  wire [      `BRN_FATE_W-1:0] s_coinc_fate_data,
    input  wire                         s_bnn_fate_valid,
    output wire                         s_bnn_fate_ready,
    input  wire [  `BRN_BNN_FATE_W-1:0] s_bnn_fate_data,
    input  wire                         classifier_paused,
    output wire [                  1:0] half_free,
    output wire                         half_closed_valid,
    output wire                         half_closed_parity,
    output wire                         m_half_valid,
    input  wire                         m_half_ready,
    output wire                         m_half_parity,
    output wire                         m_half_flush,
    output wire                         m_cnt_valid,
    input  wire                         m_cnt_ready,
    output wire [   `BRN_COUNTER_W-1:0] m_cnt_data,
    output wire                         m_cnt_last,
    output wire [`BRN_NUM_COUNTERS-1:0] m_cnt_invalid,
    input  wire                         s_scrub_valid,
    output wire                         s_scrub_ready,
    input  wire [`BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                         scrub_rsp_valid,
    output wire [`BRN_SCRUB_ADDR_W-1:0] scrub_rsp_addr,
    output wire                         scrub_rsp_corrected,
    output wire                         scrub_rsp_uncorrectable,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire                         m_log_valid,
    input  wire                         m_log_ready,
    output wire [ `BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                         log_drop_pulse,
    output wire                         sram_select
);

  // ---- Clock gate --------------------------------------------------------------------

  // Held inside the unit, so its clock tree starts at the clk_free pin
  wire clk;

  brn_clock_gate u_gate (
      .clk     (clk_free),
      .enable  (gate_request),
      .force_on(!rst_n),
      .gclk    (clk)
  );

  localparam PENDING_W = 10;
  localparam CNT_W = `BRN_COUNTER_W;
  localparam [`BRN_LOG_ARG_W-1:0] UNIT_CODE = `BRN_LOG_SRC_HIST;
  localparam [`BRN_COUNTER_IDX_W-1:0] NOCOINC = `BRN_CNT_NOCOINC;
  localparam [`BRN_COUNTER_IDX_W-1:0] AMBIGUOUS = `BRN_CNT_AMBIGUOUS;
  localparam [`BRN_COUNTER_IDX_W-1:0] ANOMALOUS = `BRN_CNT_ANOMALOUS;

  // ---- Requesters ------------------------------------------------------------

  localparam REQUESTERS = 5;
  localparam [2:0] REQ_READOUT = 3'd0;
  localparam [2:0] REQ_PENDING = 3'd1;
  localparam [2:0] REQ_COINC = 3'd2;
  localparam [2:0] REQ_BNN = 3'd3;
  localparam [2:0] REQ_SCRUB = 3'd4;

  wire [                1:0] accepting;
  wire [                1:0] counting;
  wire                       issue_ok;
  wire                       readout_credit;
  wire                       pipe_init_done;

  // ---- Fate inputs -----------------------------------------------------------

  reg                        coinc_hold_valid_reg;
  reg  [    `BRN_FATE_W-1:0] coinc_hold_reg;
  reg                        bnn_hold_valid_reg;
  reg  [`BRN_BNN_FATE_W-1:0] bnn_hold_reg;
  reg                        bnn_second_reg;

  wire                       coinc_parity = coinc_hold_reg[`BRN_FATE_W-1];
  wire                       bnn_parity = bnn_hold_reg[`BRN_FATE_W-1];

  // A fate for a half that no longer counts is dropped without an access. A held
  // fate was taken before any boundary tick that could start its half, so the
  // registered half state decides, which keeps the boundary inputs off the scrub ready.
  wire                       coinc_live = coinc_hold_valid_reg && counting[coinc_parity];
  wire                       coinc_drop = coinc_hold_valid_reg && !counting[coinc_parity];

  assign s_coinc_fate_ready = pipe_init_done && !coinc_hold_valid_reg;
  assign s_bnn_fate_ready   = pipe_init_done && !bnn_hold_valid_reg;

  // A flagged fate is counted by two grants, its class or AMBIGUOUS counter first and
  // then ANOMALOUS. The flag on any other fate is ignored. Once the first write is
  // granted the second one is never dropped, so ANOMALOUS cannot miss an event that
  // its class counter holds.
  wire [`BRN_COUNTER_IDX_W-1:0] bnn_counter = bnn_hold_reg[`BRN_COUNTER_IDX_W-1:0];
  wire bnn_class = !bnn_counter[`BRN_COUNTER_IDX_W-1];
  wire bnn_flagged = bnn_hold_reg[`BRN_FATE_ANOMALOUS] && (bnn_class || bnn_counter == AMBIGUOUS);
  wire bnn_live = bnn_hold_valid_reg && (counting[bnn_parity] || bnn_second_reg);
  wire bnn_drop = bnn_hold_valid_reg && !counting[bnn_parity] && !bnn_second_reg;

  // ---- Pending counts --------------------------------------------------------

  wire trig_parity = trig_tag[`BRN_TAG_PARITY];
  // Singles count by parity only; bank and time of the tag are not needed
  wire unused_tag_bits = ^{trig_tag[`BRN_TAG_BANK], trig_tag[`BRN_TAG_TIME]};
  wire pick_valid;
  wire pick_parity;
  wire [`BRN_COUNTER_IDX_W-1:0] pick_counter;
  wire [PENDING_W-1:0] pick_amount;
  wire pick_fate;
  wire [1:0] pending_parity;
  reg [REQUESTERS-1:0] grant;

  brn_hist_pending #(
      .PENDING_W(PENDING_W)
  ) u_pending (
      .clk             (clk),
      .rst_n           (rst_n),
      .trig_valid      (trig_valid),
      .trig_slot       (trig_slot),
      .trig_parity     (trig_parity),
      .trig_accept     (accepting[trig_parity]),
      .created_valid   (created_valid),
      .created_parity  (created_parity),
      .created_deadtime(created_deadtime),
      .created_accept  (accepting[created_parity]),
      .raw_cnt_valid   (raw_cnt_valid),
      .raw_cnt_parity  (raw_cnt_parity),
      .raw_cnt_sent    (raw_cnt_sent),
      .raw_cnt_accept  (accepting[raw_cnt_parity]),
      .take            (grant[REQ_PENDING]),
      .pick_valid      (pick_valid),
      .pick_parity     (pick_parity),
      .pick_counter    (pick_counter),
      .pick_amount     (pick_amount),
      .pick_fate       (pick_fate),
      .pending_parity  (pending_parity)
  );

  // ---- Close and readout -----------------------------------------------------

  wire [               1:0] arrive_parity;
  wire [               1:0] inflight_fate;
  wire [               1:0] pipe_inflight_fate;
  wire [       2*CNT_W-1:0] retire_add;
  wire                      clear_last_retired;
  wire                      readout_req;
  wire [               6:0] readout_addr;
  wire                      flush_req;
  wire [               6:0] flush_addr;
  wire [         CNT_W-1:0] flush_amount;
  reg                       flush_grant;
  wire                      readout_start;
  wire                      map_clear_valid;
  wire                      map_clear_parity;
  wire                      log_flush_valid;
  wire [`BRN_LOG_ARG_W-1:0] log_flush_arg;
  wire                      log_recover;
  wire                      close_busy;

  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_arrive
      assign arrive_parity[parity] = ((|trig_valid) && (trig_parity == parity)) ||
          (created_valid && (created_parity == parity)) ||
          (s_coinc_fate_valid && (s_coinc_fate_data[`BRN_FATE_W-1] == parity)) ||
          (s_bnn_fate_valid && (s_bnn_fate_data[`BRN_FATE_W-1] == parity)) ||
          (coinc_hold_valid_reg && (coinc_parity == parity)) ||
          (bnn_hold_valid_reg && (bnn_parity == parity)) ||
          (raw_cnt_valid && (raw_cnt_parity == parity));
    end
  endgenerate

  brn_hist_close u_close (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (pipe_init_done),
      .boundary_pulse    (boundary_pulse),
      .cur_parity        (cur_parity),
      .holds_parity      (holds_parity | raw_holds_parity),
      .classifier_paused (classifier_paused),
      .arrive_parity     (arrive_parity),
      .pending_parity    (pending_parity),
      .inflight_fate     (inflight_fate),
      .created_valid     (created_valid),
      .created_parity    (created_parity),
      .retire_add        (retire_add),
      .clear_last_retired(clear_last_retired),
      .accepting         (accepting),
      .counting          (counting),
      .half_free         (half_free),
      .half_closed_valid (half_closed_valid),
      .half_closed_parity(half_closed_parity),
      .m_half_valid      (m_half_valid),
      .m_half_ready      (m_half_ready),
      .m_half_parity     (m_half_parity),
      .m_half_flush      (m_half_flush),
      .readout_req       (readout_req),
      .readout_addr      (readout_addr),
      .readout_grant     (grant[REQ_READOUT]),
      .flush_req         (flush_req),
      .flush_addr        (flush_addr),
      .flush_amount      (flush_amount),
      .flush_grant       (flush_grant),
      .readout_start     (readout_start),
      .map_clear_valid   (map_clear_valid),
      .map_clear_parity  (map_clear_parity),
      .log_flush_valid   (log_flush_valid),
      .log_flush_arg     (log_flush_arg),
      .log_recover       (log_recover),
      .busy              (close_busy)
  );

  // ---- Scrub addresses past the last word ----------------------------------------

  localparam SCRUB_ADDR_W = `BRN_SCRUB_ADDR_W;

  wire                    scrub_hole = s_scrub_valid && (s_scrub_addr[SCRUB_ADDR_W-1:7] != 0);
  reg                     hole_s1_reg;
  reg                     hole_s2_reg;
  reg  [SCRUB_ADDR_W-1:0] hole_addr_s1_reg;
  reg  [SCRUB_ADDR_W-1:0] hole_addr_s2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hole_s1_reg <= 1'b0;
      hole_s2_reg <= 1'b0;
    end else begin
      hole_s1_reg <= scrub_hole && pipe_init_done;
      hole_s2_reg <= hole_s1_reg;
    end
  end

  always @(posedge clk) begin
    hole_addr_s1_reg <= s_scrub_addr;
    hole_addr_s2_reg <= hole_addr_s1_reg;
  end

  // ---- Port arbiter ----------------------------------------------------------

  // The flush of a timed-out half goes first. The other requesters take turns,
  // so none waits for more than four other grants.
  reg     [REQUESTERS-1:0] request;
  reg     [           2:0] last_grant_reg;
  reg     [           2:0] last_grant_next;
  reg                      found;
  integer                  candidate;

  always @* begin
    request              = {REQUESTERS{1'b0}};
    request[REQ_READOUT] = readout_req && readout_credit;
    request[REQ_PENDING] = pick_valid;
    request[REQ_COINC]   = coinc_live;
    request[REQ_BNN]     = bnn_live;
    request[REQ_SCRUB]   = s_scrub_valid && !scrub_hole;
  end

  always @* begin
    grant           = {REQUESTERS{1'b0}};
    flush_grant     = 1'b0;
    last_grant_next = last_grant_reg;
    found           = 1'b0;
    if (issue_ok) begin
      if (flush_req) begin
        flush_grant = 1'b1;
      end else begin
        // First requester above the last grant, else the first one at all
        for (candidate = 0; candidate < REQUESTERS; candidate = candidate + 1) begin
          if (!found && request[candidate] && (candidate > last_grant_reg)) begin
            found            = 1'b1;
            grant[candidate] = 1'b1;
            last_grant_next  = candidate[2:0];
          end
        end
        for (candidate = 0; candidate < REQUESTERS; candidate = candidate + 1) begin
          if (!found && request[candidate]) begin
            found            = 1'b1;
            grant[candidate] = 1'b1;
            last_grant_next  = candidate[2:0];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) last_grant_reg <= REQ_SCRUB;
    else last_grant_reg <= last_grant_next;
  end

  assign s_scrub_ready = grant[REQ_SCRUB] || (scrub_hole && pipe_init_done);

  // ---- Access selection ------------------------------------------------------

  reg             issue_valid;
  reg [      6:0] issue_addr;
  reg [CNT_W-1:0] issue_amount;
  reg             issue_clear;
  reg             issue_fate;
  reg             issue_scrub;

  always @* begin
    issue_valid  = flush_grant || (|grant);
    issue_addr   = flush_addr;
    issue_amount = flush_amount;
    issue_clear  = 1'b0;
    issue_fate   = 1'b0;
    issue_scrub  = 1'b0;
    if (grant[REQ_READOUT]) begin
      issue_addr   = readout_addr;
      issue_amount = {CNT_W{1'b0}};
      issue_clear  = 1'b1;
    end else if (grant[REQ_PENDING]) begin
      issue_addr   = {pick_parity, pick_counter};
      issue_amount = {{(CNT_W - PENDING_W) {1'b0}}, pick_amount};
      issue_fate   = pick_fate;
    end else if (grant[REQ_COINC]) begin
      issue_addr   = coinc_hold_reg;
      issue_amount = {{(CNT_W - 1) {1'b0}}, 1'b1};
      issue_fate   = (coinc_hold_reg[`BRN_COUNTER_IDX_W-1:0] != NOCOINC);
    end else if (grant[REQ_BNN]) begin
      issue_addr   = bnn_second_reg ? {bnn_parity, ANOMALOUS} : bnn_hold_reg[`BRN_FATE_W-1:0];
      issue_amount = {{(CNT_W - 1) {1'b0}}, 1'b1};
      issue_fate   = bnn_second_reg || (!bnn_flagged && (bnn_counter != NOCOINC));
    end else if (grant[REQ_SCRUB]) begin
      issue_addr   = s_scrub_addr[6:0];
      issue_amount = {CNT_W{1'b0}};
      issue_scrub  = 1'b1;
    end
  end

  // ---- Fate hold registers ---------------------------------------------------

  // The trigger of a flagged fate retires with the ANOMALOUS write, the later of its
  // two writes, so the close rule cannot see it retired between them
  wire bnn_done = grant[REQ_BNN] && (bnn_second_reg || !bnn_flagged);

  always @(posedge clk) begin
    if (!rst_n) begin
      coinc_hold_valid_reg <= 1'b0;
      bnn_hold_valid_reg   <= 1'b0;
      bnn_second_reg       <= 1'b0;
    end else begin
      if (s_coinc_fate_valid && s_coinc_fate_ready) coinc_hold_valid_reg <= 1'b1;
      else if (grant[REQ_COINC] || coinc_drop) coinc_hold_valid_reg <= 1'b0;

      if (s_bnn_fate_valid && s_bnn_fate_ready) bnn_hold_valid_reg <= 1'b1;
      else if (bnn_done || bnn_drop) bnn_hold_valid_reg <= 1'b0;

      if (bnn_done || bnn_drop) bnn_second_reg <= 1'b0;
      else if (grant[REQ_BNN]) bnn_second_reg <= 1'b1;
    end
  end

  // A flagged fate between its writes holds off the flush of its half
  assign inflight_fate = pipe_inflight_fate |
      {bnn_second_reg && bnn_parity, bnn_second_reg && !bnn_parity};

  always @(posedge clk) begin
    if (s_coinc_fate_valid && s_coinc_fate_ready) coinc_hold_reg <= s_coinc_fate_data;
    if (s_bnn_fate_valid && s_bnn_fate_ready) bnn_hold_reg <= s_bnn_fate_data;
  end

  // ---- Read-modify-write pipeline ----------------------------------------------

  wire       ue_valid;
  wire [6:0] ue_addr;
  wire       pipe_busy;
  wire       pipe_scrub_rsp_valid;
  wire [6:0] pipe_scrub_rsp_addr;
  wire       pipe_fn_corrected;
  wire       pipe_fn_uncorrectable;
  wire       ram_select;

  brn_hist_pipe u_pipe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (pipe_init_done),
      .issue_ok               (issue_ok),
      .readout_credit         (readout_credit),
      .issue_valid            (issue_valid),
      .issue_addr             (issue_addr),
      .issue_amount           (issue_amount),
      .issue_clear            (issue_clear),
      .issue_fate             (issue_fate),
      .issue_scrub            (issue_scrub),
      .inflight_fate          (pipe_inflight_fate),
      .retire_add             (retire_add),
      .clear_last_retired     (clear_last_retired),
      .ue_valid               (ue_valid),
      .ue_addr                (ue_addr),
      .scrub_rsp_valid        (pipe_scrub_rsp_valid),
      .scrub_rsp_addr         (pipe_scrub_rsp_addr),
      .fn_corrected           (pipe_fn_corrected),
      .fn_uncorrectable       (pipe_fn_uncorrectable),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .map_clear_valid        (map_clear_valid),
      .map_clear_parity       (map_clear_parity),
      .readout_start          (readout_start),
      .m_cnt_valid            (m_cnt_valid),
      .m_cnt_ready            (m_cnt_ready),
      .m_cnt_data             (m_cnt_data),
      .m_cnt_last             (m_cnt_last),
      .m_cnt_invalid          (m_cnt_invalid),
      .sram_select            (ram_select),
      .busy                   (pipe_busy)
  );

  assign init_done = pipe_init_done;

  // ---- Memory select ---------------------------------------------------------

  // The select is counted one tick late, so no path runs from an input to it.
  // The register holds the clock for one more tick to fall again.
  reg sram_select_reg;

  always @(posedge clk) begin
    if (!rst_n) sram_select_reg <= 1'b0;
    else sram_select_reg <= ram_select;
  end

  assign sram_select = sram_select_reg;

  // A hole is taken only in a tick without a grant, so the two never answer together
  assign scrub_rsp_valid = pipe_scrub_rsp_valid || hole_s2_reg;
  assign scrub_rsp_addr = hole_s2_reg ? hole_addr_s2_reg : {{(SCRUB_ADDR_W - 7) {1'b0}}, pipe_scrub_rsp_addr};
  wire [`BRN_ERR_COUNT_W-1:0] fn_corrected_next;
  wire [`BRN_ERR_COUNT_W-1:0] fn_uncorrectable_next;

  assign fn_corrected_next = {{(`BRN_ERR_COUNT_W - 1) {1'b0}}, pipe_fn_corrected};
  assign fn_uncorrectable_next = {{(`BRN_ERR_COUNT_W - 1) {1'b0}}, pipe_fn_uncorrectable};

  // ---- Event log -------------------------------------------------------------

  localparam DROP_W = 6;

  // One entry waits for the telemetry unit. Entries that find it taken, or
  // that lose to another entry of the same tick, are dropped and reported.
  reg log_valid_reg;
  reg [`BRN_LOG_W_ENTRY-1:0] log_data_reg;
  reg log_load;
  reg [`BRN_LOG_W_ENTRY-1:0] log_entry;
  reg [1:0] log_lost;

  wire log_room = !log_valid_reg || m_log_ready;
  wire [1:0] log_extra = {1'b0, log_recover} + {1'b0, log_flush_valid} + {1'b0, ue_valid};

  always @* begin
    log_entry = {`BRN_EV_COUNTER_UE, 17'd0, ue_addr};
    if (log_recover) log_entry = {`BRN_EV_FSM_RECOVER, UNIT_CODE};
    else if (log_flush_valid) log_entry = {`BRN_EV_CLOSE_FLUSH, log_flush_arg};

    log_load = (log_extra != 2'd0) && log_room;
    log_lost = log_load ? log_extra - 2'd1 : log_extra;
  end

  // Losses of one tick wait in a count and leave as one drop pulse a tick
  brn_log_drop #(
      .COUNT_W(DROP_W),
      .LOST_W (2)
  ) u_log_drop (
      .clk           (clk),
      .rst_n         (rst_n),
      .lost          (log_lost),
      .log_drop_pulse(log_drop_pulse)
  );

  always @(posedge clk) begin
    if (!rst_n) log_valid_reg <= 1'b0;
    else if (log_load) log_valid_reg <= 1'b1;
    else if (m_log_ready) log_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (log_load) log_data_reg <= log_entry;
  end

  assign m_log_valid = log_valid_reg;
  assign m_log_data = log_data_reg;

  // ---- Clock request ---------------------------------------------------------

  assign busy = !pipe_init_done || pipe_busy || close_busy || pick_valid || hole_s1_reg || hole_s2_reg ||
      (|pending_parity) || coinc_hold_valid_reg || bnn_hold_valid_reg || log_valid_reg ||
      log_drop_pulse || sram_select_reg;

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
