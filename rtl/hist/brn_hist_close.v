// ============================================================================
// brn_hist_close.v : half ownership, close rule and readout sequencing
// ============================================================================

`include "brn_defs.vh"

module brn_hist_close (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        init_done,
    input  wire                        boundary_pulse,
    input  wire                        cur_parity,
    input  wire [                 1:0] holds_parity,
    input  wire                        classifier_paused,
    input  wire [                 1:0] arrive_parity,
    input  wire [                 1:0] pending_parity,
    input  wire [                 1:0] inflight_fate,
    input  wire                        created_valid,
    input  wire                        created_parity,
    input  wire [2*`BRN_COUNTER_W-1:0] retire_add,
    input  wire                        clear_last_retired,
    output wire [                 1:0] accepting,
    output wire [                 1:0] counting,
    output wire [                 1:0] half_free,
    output wire                        half_closed_valid,
    output wire                        half_closed_parity,
    output wire                        m_half_valid,
    input  wire                        m_half_ready,
    output wire                        m_half_parity,
    output wire                        m_half_flush,
    output wire                        readout_req,
    output wire [                 6:0] readout_addr,
    input  wire                        readout_grant,
    output wire                        flush_req,
    output wire [                 6:0] flush_addr,
    output wire [  `BRN_COUNTER_W-1:0] flush_amount,
    input  wire                        flush_grant,
    output wire                        readout_start,
    output wire                        map_clear_valid,
    output wire                        map_clear_parity,
    output wire                        log_flush_valid,
    output wire [  `BRN_LOG_ARG_W-1:0] log_flush_arg,
    output wire                        log_recover,
    output wire                        busy
);

  localparam CNT_W = `BRN_COUNTER_W;
  localparam IDX_W = `BRN_COUNTER_IDX_W;
  localparam TIMER_W = 21;
  localparam integer GUARD_TICKS = `BRN_GUARD_TICKS;
  localparam integer GUARD_LAST_TICK = GUARD_TICKS - 1;
  localparam integer CLOSE_TIMEOUT = `BRN_CLOSE_TIMEOUT;
  localparam [TIMER_W-1:0] GUARD_LAST = GUARD_LAST_TICK[TIMER_W-1:0];
  localparam [TIMER_W-1:0] TIMEOUT = CLOSE_TIMEOUT[TIMER_W-1:0];
  localparam [TIMER_W-1:0] CLEAR_LIMIT = 21'd15;
  localparam integer LAST_COUNTER_INDEX = `BRN_NUM_COUNTERS - 1;
  localparam [IDX_W-1:0] LAST_COUNTER = LAST_COUNTER_INDEX[IDX_W-1:0];
  localparam [15:0] FLUSH_ARG_MAX = 16'hFFFF;

  // ---- States ----------------------------------------------------------------

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_GUARD = 4'd1;
  localparam [STATE_W-1:0] ST_WAIT = 4'd2;
  localparam [STATE_W-1:0] ST_DRAIN = 4'd3;
  localparam [STATE_W-1:0] ST_FLUSH = 4'd4;
  localparam [STATE_W-1:0] ST_OFFER = 4'd5;
  localparam [STATE_W-1:0] ST_READOUT = 4'd6;
  localparam [STATE_W-1:0] ST_CLEAR = 4'd7;

  wire [STATE_W-1:0] state;
  reg [STATE_W-1:0] state_next;
  wire close_parity;
  reg close_parity_next;
  wire [TIMER_W-1:0] timer;
  reg [TIMER_W-1:0] timer_next;
  wire flush_flag;
  reg flush_flag_next;
  wire flush_step;
  reg flush_step_next;
  reg [CNT_W-1:0] flush_amount_next;
  wire [IDX_W-1:0] readout_index;
  reg [IDX_W-1:0] readout_index_next;
  reg closed_pulse_reg;
  reg closed_pulse_next;
  reg flush_log_reg;

  wire active_valid;
  wire active_parity;

  // ---- Half ownership --------------------------------------------------------

  wire left_parity = !cur_parity;
  wire start_close = boundary_pulse && active_valid && (active_parity == left_parity);
  wire closing_open = (state == ST_GUARD) || (state == ST_WAIT);

  // The active half and the closing half live for a whole period, so they are
  // triplicated. An upset in either would close the wrong half.
  /* verilator lint_off UNUSEDSIGNAL */
  wire active_mismatch;
  wire close_parity_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH(2)
  ) u_active (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (boundary_pulse),
      .wdata   ({1'b1, cur_parity}),
      .q       ({active_valid, active_parity}),
      .mismatch(active_mismatch)
  );

  brn_tmr_reg #(
      .WIDTH(1)
  ) u_close_parity (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (close_parity_next != close_parity),
      .wdata   (close_parity_next),
      .q       (close_parity),
      .mismatch(close_parity_mismatch)
  );

  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_half
      assign counting[parity] = (active_valid && (active_parity == parity)) ||
          (closing_open && (close_parity == parity));
      assign accepting[parity] = counting[parity] || (boundary_pulse && (cur_parity == parity));
      // Only registered state feeds this output, so a half shows taken from the tick
      // after its boundary tick. The scheduler reads the other half in that tick.
      assign half_free[parity] = init_done &&
          !(active_valid && (active_parity == parity)) &&
          !((state != ST_IDLE) && (close_parity == parity));
    end
  endgenerate

  assign map_clear_valid  = boundary_pulse;
  assign map_clear_parity = cur_parity;

  // ---- Created and retired triggers ------------------------------------------

  wire [CNT_W-1:0] created_count[0:1];
  wire [CNT_W-1:0] retired_count[0:1];

  wire [CNT_W-1:0] open_count = created_count[close_parity] - retired_count[close_parity];
  wire             flush_take = (state == ST_DRAIN) && !pending_parity[close_parity] &&
      !inflight_fate[close_parity];

  // Both counts of each parity live as long as a period, so they are triplicated
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_count
      wire created_add = created_valid && (created_parity == parity) && accepting[parity];
      wire retired_flush = flush_take && (close_parity == parity);
      wire [CNT_W-1:0] retired_amount = retire_add[CNT_W*parity+:CNT_W];

      // A copy that differs is repaired on the next edge and needs no report
      /* verilator lint_off UNUSEDSIGNAL */
      wire created_mismatch;
      wire retired_mismatch;
      /* verilator lint_on UNUSEDSIGNAL */

      brn_tmr_reg #(
          .WIDTH(CNT_W)
      ) u_created (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (created_add),
          .wdata   (created_count[parity] + 1'b1),
          .q       (created_count[parity]),
          .mismatch(created_mismatch)
      );

      // The flushed triggers count as retired, so both counts agree again
      brn_tmr_reg #(
          .WIDTH(CNT_W)
      ) u_retired (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (retired_flush || (retired_amount != {CNT_W{1'b0}})),
          .wdata   (retired_flush ? created_count[parity] : retired_count[parity] + retired_amount),
          .q       (retired_count[parity]),
          .mismatch(retired_mismatch)
      );
    end
  endgenerate

  // ---- Close rule ------------------------------------------------------------

  wire close_ready = !holds_parity[close_parity] && !arrive_parity[close_parity] &&
      !pending_parity[close_parity] && (open_count == {CNT_W{1'b0}});

  // More fates than triggers can only follow an upset; nothing is added then
  wire [CNT_W-1:0] flush_count = open_count[CNT_W-1] ? {CNT_W{1'b0}} : open_count;

  // ---- Sequencer -------------------------------------------------------------

  reg state_recover;

  always @* begin
    state_next         = state;
    close_parity_next  = close_parity;
    timer_next         = timer;
    flush_flag_next    = flush_flag;
    flush_step_next    = flush_step;
    flush_amount_next  = flush_amount;
    readout_index_next = readout_index;
    closed_pulse_next  = 1'b0;
    state_recover      = 1'b0;

    case (state)
      // The timer is held at zero, so a state entered by an upset keeps its limit
      ST_IDLE: begin
        timer_next = {TIMER_W{1'b0}};
        if (start_close) begin
          state_next        = ST_GUARD;
          close_parity_next = left_parity;
          timer_next        = {{(TIMER_W - 1) {1'b0}}, 1'b1};
          flush_flag_next   = 1'b0;
        end
      end

      ST_GUARD: begin
        if (timer >= GUARD_LAST) begin
          state_next = ST_WAIT;
          timer_next = {TIMER_W{1'b0}};
        end else begin
          timer_next = timer + 1'b1;
        end
      end

      ST_WAIT: begin
        if (close_ready) begin
          state_next        = ST_OFFER;
          closed_pulse_next = 1'b1;
        end else if (timer >= TIMEOUT) begin
          state_next      = ST_DRAIN;
          flush_flag_next = 1'b1;
        end else if (!classifier_paused) begin
          timer_next = timer + 1'b1;
        end
      end

      ST_DRAIN: begin
        if (flush_take) begin
          state_next        = ST_FLUSH;
          flush_amount_next = flush_count;
          flush_step_next   = 1'b0;
        end
      end

      ST_FLUSH: begin
        if (flush_grant) begin
          flush_step_next = 1'b1;
          if (flush_step) begin
            state_next        = ST_OFFER;
            closed_pulse_next = 1'b1;
          end
        end
      end

      ST_OFFER: begin
        if (m_half_ready) begin
          state_next         = ST_READOUT;
          readout_index_next = {IDX_W{1'b0}};
        end
      end

      ST_READOUT: begin
        if (readout_grant) begin
          readout_index_next = readout_index + 1'b1;
          if (readout_index == LAST_COUNTER) begin
            state_next = ST_CLEAR;
            timer_next = {TIMER_W{1'b0}};
          end
        end
      end

      // The last clear retires four ticks after its grant. A clear lost to an upset
      // would hold the half for good, so the state gives up after CLEAR_LIMIT ticks.
      ST_CLEAR: begin
        if (clear_last_retired) begin
          state_next = ST_IDLE;
        end else if (timer >= CLEAR_LIMIT) begin
          state_next    = ST_IDLE;
          state_recover = 1'b1;
        end else begin
          timer_next = timer + 1'b1;
        end
      end

      default: begin
        state_next    = ST_IDLE;
        state_recover = 1'b1;
      end
    endcase
  end

  // ---- Sequencer state -------------------------------------------------------

  // The state, its timer and the flush flag live through a whole close, so they are
  // triplicated. A single upset in them would otherwise add or lose a packet, end a
  // guard or close wait early, or change the flush bit of the packet.
  /* verilator lint_off UNUSEDSIGNAL */
  wire state_mismatch;
  wire timer_mismatch;
  wire flush_flag_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(ST_IDLE)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (state_next),
      .q       (state),
      .mismatch(state_mismatch)
  );

  brn_tmr_reg #(
      .WIDTH      (TIMER_W),
      .RESET_VALUE({TIMER_W{1'b0}})
  ) u_timer (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (timer_next),
      .q       (timer),
      .mismatch(timer_mismatch)
  );

  brn_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_flush_flag (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (flush_flag_next),
      .q       (flush_flag),
      .mismatch(flush_flag_mismatch)
  );

  // ---- Readout and flush fields ----------------------------------------------

  // These are held through a whole readout or flush, where one upset would send
  // wrong counters or a wrong flush count, so they are triplicated like the state.
  /* verilator lint_off UNUSEDSIGNAL */
  wire readout_index_mismatch;
  wire flush_step_mismatch;
  wire flush_amount_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH      (IDX_W),
      .RESET_VALUE({IDX_W{1'b0}})
  ) u_readout_index (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (readout_index_next),
      .q       (readout_index),
      .mismatch(readout_index_mismatch)
  );

  brn_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_flush_step (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (flush_step_next),
      .q       (flush_step),
      .mismatch(flush_step_mismatch)
  );

  brn_tmr_reg #(
      .WIDTH      (CNT_W),
      .RESET_VALUE({CNT_W{1'b0}})
  ) u_flush_amount (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (flush_amount_next),
      .q       (flush_amount),
      .mismatch(flush_amount_mismatch)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      closed_pulse_reg <= 1'b0;
      flush_log_reg    <= 1'b0;
    end else begin
      closed_pulse_reg <= closed_pulse_next;
      flush_log_reg    <= flush_take;
    end
  end

  // ---- Outputs ---------------------------------------------------------------

  assign half_closed_valid = closed_pulse_reg;
  assign half_closed_parity = close_parity;

  assign m_half_valid = (state == ST_OFFER);
  assign m_half_parity = close_parity;
  assign m_half_flush = flush_flag;
  assign readout_start = (state == ST_OFFER) && m_half_ready;

  assign readout_req = (state == ST_READOUT);
  assign readout_addr = {close_parity, readout_index};

  assign flush_req = (state == ST_FLUSH);
  assign flush_addr = {close_parity, flush_step ? `BRN_CNT_FLUSHED : `BRN_CNT_RELOAD};

  // The entry is logged in the tick after the flush count is taken, from its
  // register, so the log load does not wait on the subtract.
  wire [15:0] flush_logged = (flush_amount[CNT_W-1:16] != {(CNT_W - 16) {1'b0}}) ?
      FLUSH_ARG_MAX : flush_amount[15:0];

  assign log_flush_valid = flush_log_reg;
  assign log_flush_arg   = {flush_logged, 7'd0, close_parity};
  assign log_recover     = state_recover;

  assign busy            = (state != ST_IDLE);

endmodule
