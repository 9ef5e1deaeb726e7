// ============================================================================
// brn_sel_rail.v : supervisor state machine and baseline of one rail
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct

module brn_sel_rail #(
    parameter STEP_W = 19
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    sample_valid,
    input  wire [`BRN_SENSE_W-1:0] sample_data,
    input  wire                    rail_en_req,
    input  wire [`BRN_SENSE_W-1:0] rail_delta,
    input  wire [`BRN_SENSE_W-1:0] rail_on_step,
    input  wire [`BRN_SENSE_W-1:0] rail_tol,
    input  wire [             6:0] rail_holdoff_ms,
    input  wire [            11:0] rail_settle,
    input  wire [            11:0] rail_mask_time,
    input  wire [             7:0] rail_window,
    input  wire [             3:0] rail_base_shift,
    input  wire                    step_valid,
    input  wire [      STEP_W-1:0] step_value,
    input  wire                    clear_valid,
    input  wire                    second_tick,
    output wire                    rail_en,
    output wire [             2:0] state,
    output reg                     trip_pulse,
    output reg                     acquire_fail_pulse,
    output wire [`BRN_SENSE_W-1:0] acquire_mean,
    output reg                     perm_off_pulse,
    output reg                     repower_pulse,
    output reg                     cleared_pulse,
    output reg                     recover_pulse,
    output wire [`BRN_SENSE_W-1:0] baseline
);

  localparam SENSE_W = `BRN_SENSE_W;
  localparam ACC_W = SENSE_W + 8;
  localparam OUT_W = 14;
  localparam HOLD_W = 12;
  localparam ACQ_N_W = 4;
  localparam SUM_W = SENSE_W + ACQ_N_W;
  localparam HOLDOFF_W = 23;
  localparam AGE_W = `BRN_SECONDS_W;
  localparam LIMIT_W = 18;
  localparam WIDE_W = STEP_W + 2;

  // ---- States ----------------------------------------------------------------

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_OFF = 3'd0;
  localparam [STATE_W-1:0] ST_SETTLE = 3'd1;
  localparam [STATE_W-1:0] ST_ACQUIRE = 3'd2;
  localparam [STATE_W-1:0] ST_ON = 3'd3;
  localparam [STATE_W-1:0] ST_HOLDOFF = 3'd4;
  localparam [STATE_W-1:0] ST_DEAD = 3'd5;

  localparam [1:0] OVER_TRIP = 2'd2;
  localparam [ACQ_N_W-1:0] ACQ_LAST = 4'd15;
  localparam [AGE_W-1:0] AGE_NONE = {AGE_W{1'b1}};
  localparam signed [WIDE_W-1:0] OUT_MAX = 8191;
  localparam signed [WIDE_W-1:0] OUT_MIN = -8192;

  // ---- Triplicated state -----------------------------------------------------

  localparam RAIL_STATE_W = 1 + STATE_W + 1 + 2 + ACC_W + OUT_W + HOLD_W + ACQ_N_W + SUM_W +
      HOLDOFF_W + 2 * AGE_W;
  localparam [RAIL_STATE_W-1:0] RAIL_STATE_RESET = {
    1'b0,
    ST_OFF,
    1'b0,
    2'd0,
    {ACC_W{1'b0}},
    {OUT_W{1'b0}},
    {HOLD_W{1'b0}},
    {ACQ_N_W{1'b0}},
    {SUM_W{1'b0}},
    {HOLDOFF_W{1'b0}},
    AGE_NONE,
    AGE_NONE
  };

  wire                 rail_en_q;
  wire [  STATE_W-1:0] state_q;
  wire                 masked_q;
  wire [          1:0] over_q;
  wire [    ACC_W-1:0] baseline_acc_q;
  wire [    OUT_W-1:0] outstanding_q;
  wire [   HOLD_W-1:0] hold_q;
  wire [  ACQ_N_W-1:0] acq_count_q;
  wire [    SUM_W-1:0] acq_sum_q;
  wire [HOLDOFF_W-1:0] holdoff_q;
  wire [    AGE_W-1:0] age_new_q;
  wire [    AGE_W-1:0] age_old_q;

  reg                  rail_en_next;
  reg  [  STATE_W-1:0] state_next;
  reg                  masked_next;
  reg  [          1:0] over_next;
  reg  [    ACC_W-1:0] baseline_acc_next;
  reg  [    OUT_W-1:0] outstanding_next;
  reg  [   HOLD_W-1:0] hold_next;
  reg  [  ACQ_N_W-1:0] acq_count_next;
  reg  [    SUM_W-1:0] acq_sum_next;
  reg  [HOLDOFF_W-1:0] holdoff_next;
  reg  [    AGE_W-1:0] age_new_next;
  reg  [    AGE_W-1:0] age_old_next;

  brn_tmr_reg #(
      .WIDTH      (RAIL_STATE_W),
      .RESET_VALUE(RAIL_STATE_RESET)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .wdata({
        rail_en_next,
        state_next,
        masked_next,
        over_next,
        baseline_acc_next,
        outstanding_next,
        hold_next,
        acq_count_next,
        acq_sum_next,
        holdoff_next,
        age_new_next,
        age_old_next
      }),
      .q({
        rail_en_q,
        state_q,
        masked_q,
        over_q,
        baseline_acc_q,
        outstanding_q,
        hold_q,
        acq_count_q,
        acq_sum_q,
        holdoff_q,
        age_new_q,
        age_old_q
      }),
      .mismatch()
  );

  // ---- Settings --------------------------------------------------------------

  // Zero is out of range for every timing register, so it is taken as 1.
  wire [HOLD_W-1:0] settle_len = (rail_settle == 12'd0) ? 12'd1 : rail_settle;
  wire [HOLD_W-1:0] mask_len = (rail_mask_time == 12'd0) ? 12'd1 : rail_mask_time;
  wire [6:0] holdoff_ms = (rail_holdoff_ms == 7'd0) ? 7'd1 : rail_holdoff_ms;
  wire [AGE_W-1:0] window_len = (rail_window == 8'd0) ? 8'd1 : rail_window;
  wire [3:0] base_shift = (rail_base_shift == 4'd0) ? 4'd1 :
      (rail_base_shift > 4'd8) ? 4'd8 : rail_base_shift;

  // 64,000 ticks a millisecond, as 2^16 - 2^10 - 2^9
  wire [HOLDOFF_W-1:0] holdoff_ms_wide = {{(HOLDOFF_W - 7) {1'b0}}, holdoff_ms};
  wire [HOLDOFF_W-1:0] holdoff_load = (holdoff_ms_wide << 16) - (holdoff_ms_wide << 10) -
      (holdoff_ms_wide << 9) - 23'd1;

  // ---- Limits ----------------------------------------------------------------

  assign baseline = baseline_acc_q[ACC_W-1:8];
  wire supervising = (state_q == ST_SETTLE) || (state_q == ST_ACQUIRE) || (state_q == ST_ON);
  wire masked_mode = (state_q == ST_SETTLE) || (state_q == ST_ACQUIRE) ||
      ((state_q == ST_ON) && masked_q);

  wire signed [LIMIT_W-1:0] sample_wide = $signed({{(LIMIT_W - SENSE_W) {1'b0}}, sample_data});
  wire signed [LIMIT_W-1:0] baseline_wide = $signed({{(LIMIT_W - SENSE_W) {1'b0}}, baseline});
  wire signed [LIMIT_W-1:0] tol_wide = $signed({{(LIMIT_W - SENSE_W) {1'b0}}, rail_tol});
  wire signed [LIMIT_W-1:0] delta_wide = $signed({{(LIMIT_W - SENSE_W) {1'b0}}, rail_delta});
  wire signed [LIMIT_W-1:0] outstanding_wide = {
    {(LIMIT_W - OUT_W) {outstanding_q[OUT_W-1]}}, outstanding_q
  };

  wire signed [LIMIT_W-1:0] reference_level = baseline_wide + outstanding_wide;
  wire signed [LIMIT_W-1:0] limit_on = baseline_wide + delta_wide;
  wire signed [LIMIT_W-1:0] limit_masked = reference_level + tol_wide + delta_wide;
  wire over = masked_mode ? (sample_wide > limit_masked) : (sample_wide > limit_on);
  wire [1:0] over_inc = (over_q == 2'd3) ? 2'd3 : over_q + 2'd1;
  wire trip_over = sample_valid && supervising && over && (over_q >= OVER_TRIP);

  // ---- Acquisition -----------------------------------------------------------

  // The mean is compared as the sum against 16 times the bounds, so no divide
  // and no add sits in front of the compare.
  localparam BOUND_W = LIMIT_W + ACQ_N_W;
  wire [SUM_W-1:0] acq_sum_add = acq_sum_q + {{ACQ_N_W{1'b0}}, sample_data};
  wire signed [BOUND_W-1:0] acq_sum_wide = $signed({{(BOUND_W - SUM_W) {1'b0}}, acq_sum_add});
  wire signed [LIMIT_W-1:0] bound_low = reference_level - tol_wide;
  wire signed [LIMIT_W-1:0] bound_high = reference_level + tol_wide;
  wire signed [BOUND_W-1:0] sum_low = {bound_low, {ACQ_N_W{1'b0}}};
  wire signed [BOUND_W-1:0] sum_high = {bound_high, {ACQ_N_W{1'b1}}};
  wire acq_accept = (acq_sum_wide >= sum_low) && (acq_sum_wide <= sum_high);
  wire acq_done = sample_valid && (state_q == ST_ACQUIRE) && (acq_count_q == ACQ_LAST);
  wire acq_fail = acq_done && !trip_over && !acq_accept;

  assign acquire_mean = acq_sum_add[SUM_W-1:ACQ_N_W];

  // ---- Baseline filter -------------------------------------------------------

  // The step (S * 256 - A) >>> k is taken apart as S * 2^(8-k) - ceil(A / 2^k), so
  // the shifts come first and one sum of four terms follows, in place of a subtract,
  // a shift and an add in a row.
  wire [ACC_W:0] sample_scaled = {1'b0, sample_data, 8'd0} >> base_shift;
  wire [ACC_W:0] baseline_scaled = {1'b0, baseline_acc_q} >> base_shift;
  wire baseline_rounds = |(baseline_acc_q & ~({ACC_W{1'b1}} << base_shift));
  // The sum stays inside 0 to 2^20 - 1, so its top bit is never set
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W:0] filter_sum = {1'b0, baseline_acc_q} + sample_scaled - baseline_scaled -
      {{ACC_W{1'b0}}, baseline_rounds};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- Trip window -----------------------------------------------------------

  wire [AGE_W-1:0] age_new_inc = (second_tick && age_new_q != AGE_NONE) ? age_new_q + 8'd1 :
      age_new_q;
  wire [AGE_W-1:0] age_old_inc = (second_tick && age_old_q != AGE_NONE) ? age_old_q + 8'd1 :
      age_old_q;
  wire third_trip = age_old_q < window_len;

  // ---- Commanded steps -------------------------------------------------------

  function [OUT_W-1:0] saturate;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > OUT_MAX) saturate = OUT_MAX[OUT_W-1:0];
      else if (value < OUT_MIN) saturate = OUT_MIN[OUT_W-1:0];
      else saturate = value[OUT_W-1:0];
    end
  endfunction

  wire signed [WIDE_W-1:0] step_wide = {{(WIDE_W - STEP_W) {step_value[STEP_W-1]}}, step_value};
  wire signed [WIDE_W-1:0] outstanding_grow = {
    {(WIDE_W - OUT_W) {outstanding_q[OUT_W-1]}}, outstanding_q
  } + step_wide;
  wire [OUT_W-1:0] outstanding_add = saturate(outstanding_grow);
  wire [OUT_W-1:0] outstanding_set = saturate(step_wide);
  wire [HOLD_W-1:0] hold_extend = (hold_q > mask_len) ? hold_q : mask_len;

  // ---- Next state ------------------------------------------------------------

  always @* begin
    state_next         = state_q;
    masked_next        = masked_q;
    over_next          = over_q;
    baseline_acc_next  = baseline_acc_q;
    outstanding_next   = outstanding_q;
    hold_next          = hold_q;
    acq_count_next     = acq_count_q;
    acq_sum_next       = acq_sum_q;
    holdoff_next       = holdoff_q;
    age_new_next       = age_new_inc;
    age_old_next       = age_old_inc;
    trip_pulse         = 1'b0;
    acquire_fail_pulse = 1'b0;
    perm_off_pulse     = 1'b0;
    repower_pulse      = 1'b0;
    cleared_pulse      = 1'b0;
    recover_pulse      = 1'b0;

    case (state_q)
      ST_OFF: begin
        if (rail_en_req) begin
          state_next        = ST_SETTLE;
          masked_next       = 1'b0;
          over_next         = 2'd0;
          baseline_acc_next = {ACC_W{1'b0}};
          outstanding_next  = saturate({{(WIDE_W - SENSE_W) {1'b0}}, rail_on_step});
          hold_next         = settle_len;
        end
      end

      ST_SETTLE, ST_ACQUIRE, ST_ON: begin
        if (trip_over || acq_fail) begin
          trip_pulse         = trip_over;
          acquire_fail_pulse = acq_fail;
          masked_next        = 1'b0;
          over_next          = 2'd0;
          holdoff_next       = holdoff_load;
          if (third_trip) begin
            state_next     = ST_DEAD;
            perm_off_pulse = 1'b1;
          end else begin
            state_next   = ST_HOLDOFF;
            age_old_next = age_new_inc;
            age_new_next = {AGE_W{1'b0}};
          end
        end else if (!rail_en_req) begin
          state_next  = ST_OFF;
          masked_next = 1'b0;
          over_next   = 2'd0;
        end else begin
          // Sample first, then a step of the same tick on top of its result
          if (sample_valid) begin
            over_next = over ? over_inc : 2'd0;
            case (state_q)
              ST_SETTLE: begin
                if (hold_q <= 12'd1) begin
                  state_next     = ST_ACQUIRE;
                  hold_next      = {HOLD_W{1'b0}};
                  acq_count_next = {ACQ_N_W{1'b0}};
                  acq_sum_next   = {SUM_W{1'b0}};
                end else begin
                  hold_next = hold_q - 12'd1;
                end
              end
              ST_ACQUIRE: begin
                if (acq_done) begin
                  state_next        = ST_ON;
                  masked_next       = 1'b0;
                  baseline_acc_next = {acq_sum_add, 4'd0};
                  outstanding_next  = {OUT_W{1'b0}};
                end else begin
                  acq_count_next = acq_count_q + 4'd1;
                  acq_sum_next   = acq_sum_add;
                end
              end
              default: begin
                if (masked_q) begin
                  if (hold_q <= 12'd1) begin
                    state_next     = ST_ACQUIRE;
                    masked_next    = 1'b0;
                    hold_next      = {HOLD_W{1'b0}};
                    acq_count_next = {ACQ_N_W{1'b0}};
                    acq_sum_next   = {SUM_W{1'b0}};
                  end else begin
                    hold_next = hold_q - 12'd1;
                  end
                end else if (!over) begin
                  baseline_acc_next = filter_sum[ACC_W-1:0];
                end
              end
            endcase
          end

          if (step_valid) begin
            if (acq_done) begin
              outstanding_next = outstanding_set;
            end else if (masked_mode) begin
              outstanding_next = outstanding_add;
            end else begin
              outstanding_next = outstanding_set;
            end
            if (state_next == ST_SETTLE) begin
              hold_next = hold_extend;
            end else begin
              state_next  = ST_ON;
              masked_next = 1'b1;
              hold_next   = mask_len;
            end
          end
        end
      end

      ST_HOLDOFF: begin
        if (step_valid) begin
          outstanding_next = outstanding_add;
        end
        if (holdoff_q == {HOLDOFF_W{1'b0}}) begin
          if (rail_en_req) begin
            state_next    = ST_SETTLE;
            hold_next     = settle_len;
            repower_pulse = 1'b1;
          end else begin
            state_next = ST_OFF;
          end
        end else begin
          holdoff_next = holdoff_q - 23'd1;
        end
      end

      ST_DEAD: begin
        if (clear_valid) begin
          state_next    = ST_OFF;
          age_new_next  = AGE_NONE;
          age_old_next  = AGE_NONE;
          cleared_pulse = 1'b1;
        end
      end

      default: begin
        state_next    = ST_OFF;
        masked_next   = 1'b0;
        over_next     = 2'd0;
        recover_pulse = 1'b1;
      end
    endcase

    rail_en_next = rail_en_req &&
        ((state_next == ST_SETTLE) || (state_next == ST_ACQUIRE) || (state_next == ST_ON));
  end

  assign rail_en = rail_en_q;
  assign state   = state_q;

endmodule
