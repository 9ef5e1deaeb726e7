// ============================================================================
// brn_anom_link_checker.sv : anomaly start, result and cancel bookkeeping
// ============================================================================

`include "brn_defs.vh"

module brn_anom_link_checker #(
    parameter int PASS_TICKS = 143,
    parameter int HOLD_TICKS = `BRN_ANOM_HOLD_TICKS
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          start_valid,
    input logic                          start_ready,
    input logic [  `BRN_ANOM_PASS_W-1:0] start_pass,
    input logic [`BRN_ANOM_THRESH_W-1:0] start_threshold,
    input logic                          result_valid,
    input logic                          result_ready,
    input logic [`BRN_ANOM_RESULT_W-1:0] result_data,
    input logic                          cancel_valid,
    input logic [  `BRN_ANOM_PASS_W-1:0] cancel_pass,
    input logic                          recover_pulse,
    input logic                          enter_valid,
    input logic [  `BRN_ANOM_PASS_W-1:0] enter_pass
);

  localparam int PASS_W = `BRN_ANOM_PASS_W;
  localparam int PASSES = 1 << PASS_W;
  localparam int AGE_W = 10;
  localparam int AGE_MAX = (1 << AGE_W) - 1;
  localparam int HOLD_W = 8;
  localparam logic [HOLD_W-1:0] LAST_HOLD = HOLD_W'(HOLD_TICKS - 1);
  // A result enters the buffer at the earliest one tick after its start, so an entry
  // that a younger result overtakes must be older than the drop time.
  localparam int DROP_MIN = HOLD_TICKS + 1;
  // Latest tick, after the start, at which a result can still be held.
  localparam int HELD_MAX = PASS_TICKS + HOLD_TICKS + 1;

  // ---- Link fields -------------------------------------------------------------

  wire                           start_take = start_valid && start_ready;
  wire                           result_take = result_valid && result_ready;
  wire  [            PASS_W-1:0] result_pass = result_data[PASS_W-1:0];
  wire  [ `BRN_ANOM_SCORE_W-1:0] result_score = result_data[PASS_W+:`BRN_ANOM_SCORE_W];
  wire                           result_flag = result_data[`BRN_ANOM_RESULT_W-2];
  wire                           result_uncorrectable = result_data[`BRN_ANOM_RESULT_W-1];

  // ---- Outstanding passes ------------------------------------------------------

  // A pass is outstanding from its start until its result is taken into the
  // classifier's result register, it is cancelled, or a younger result is taken after
  // it has been held past the drop. A taken result ends its pass even if the classifier
  // then drops it. The age of an ended number tells a second ending from a cancel of a
  // number long free.
  logic [            PASS_W-1:0] next_pass_reg;
  logic [            PASSES-1:0] outstanding_reg;
  logic [            PASSES-1:0] started_reg;
  logic [            PASSES-1:0] lost_reg;
  logic [            PASSES-1:0] ended_reg;
  logic [             AGE_W-1:0] age_reg                                                  [PASSES];
  logic [`BRN_ANOM_THRESH_W-1:0] threshold_reg                                            [PASSES];
  logic [             AGE_W-1:0] ended_age_reg                                            [PASSES];

  function automatic logic [PASS_W-1:0] distance(input logic [PASS_W-1:0] pass,
                                                 input logic [PASS_W-1:0] next_pass);
    return next_pass - pass;
  endfunction

  // Outstanding passes older than the result taken, and whether each may be skipped
  logic [PASSES-1:0] overtaken;
  logic              overtaken_early;

  always_comb begin
    overtaken       = '0;
    overtaken_early = 1'b0;
    for (int pass = 0; pass < PASSES; pass++) begin
      if (result_take && outstanding_reg[pass] && distance(
              PASS_W'(pass), next_pass_reg
          ) > distance(
              result_pass, next_pass_reg
          )) begin
        overtaken[pass] = 1'b1;
        if (age_reg[pass] < AGE_W'(DROP_MIN) && !lost_reg[pass]) overtaken_early = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_pass_reg   <= '0;
      outstanding_reg <= '0;
      started_reg     <= '0;
      lost_reg        <= '0;
      ended_reg       <= '0;
      for (int pass = 0; pass < PASSES; pass++) begin
        age_reg[pass]       <= '0;
        ended_age_reg[pass] <= '0;
        threshold_reg[pass] <= '0;
      end
    end else begin
      for (int pass = 0; pass < PASSES; pass++) begin
        if (age_reg[pass] != AGE_W'(AGE_MAX)) age_reg[pass] <= age_reg[pass] + 1'b1;
        if (ended_age_reg[pass] != AGE_W'(AGE_MAX))
          ended_age_reg[pass] <= ended_age_reg[pass] + 1'b1;
        if (overtaken[pass]) outstanding_reg[pass] <= 1'b0;
      end
      if (result_take && outstanding_reg[result_pass]) begin
        outstanding_reg[result_pass] <= 1'b0;
        ended_reg[result_pass]       <= 1'b1;
        ended_age_reg[result_pass]   <= '0;
      end
      if (cancel_valid && outstanding_reg[cancel_pass]) begin
        outstanding_reg[cancel_pass] <= 1'b0;
        ended_reg[cancel_pass]       <= 1'b1;
        ended_age_reg[cancel_pass]   <= '0;
      end
      if (recover_pulse && outstanding_reg[next_pass_reg-1'b1])
        lost_reg[next_pass_reg-1'b1] <= 1'b1;
      if (start_take) begin
        next_pass_reg               <= start_pass + 1'b1;
        outstanding_reg[start_pass] <= 1'b1;
        started_reg[start_pass]     <= 1'b1;
        lost_reg[start_pass]        <= 1'b0;
        ended_reg[start_pass]       <= 1'b0;
        age_reg[start_pass]         <= '0;
        threshold_reg[start_pass]   <= start_threshold;
      end
    end
  end

  // ---- Passes held by the anomaly unit -------------------------------------------

  // The model of the link proof. A pass is live from its start until its result is
  // taken into the classifier's result register, it is cancelled (also in the tick of
  // its own start) or its result has been held 256 ticks since it entered the result
  // buffer. Each pass keeps the passes started before it, so order does not depend on
  // the 3-bit numbers. A pass that has not entered the buffer PASS_TICKS after its
  // start, or whose sequencer recovered, is taken off, so that one upset does not fail
  // every later check.
  logic [PASSES-1:0] live_reg;
  logic [PASSES-1:0] entered_reg;
  logic [PASSES-1:0] closed_reg;
  logic [PASSES-1:0] before_reg                       [PASSES];
  logic [HOLD_W-1:0] hold_reg                         [PASSES];
  logic              removing_reg;

  wire  [PASSES-1:0] held = live_reg & entered_reg;
  wire  [PASSES-1:0] flying = live_reg & ~entered_reg;
  logic [PASSES-1:0] overdue;

  always_comb begin
    for (int pass = 0; pass < PASSES; pass++)
    overdue[pass] = flying[pass] && age_reg[pass] > AGE_W'(PASS_TICKS);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_reg     <= '0;
      entered_reg  <= '0;
      closed_reg   <= '0;
      removing_reg <= 1'b0;
      for (int pass = 0; pass < PASSES; pass++) begin
        before_reg[pass] <= '0;
        hold_reg[pass]   <= '0;
      end
    end else begin
      removing_reg <= cancel_valid && live_reg[cancel_pass] &&
          (entered_reg[cancel_pass] || (enter_valid && enter_pass == cancel_pass));

      // Hold time and the 256-tick drop
      for (int pass = 0; pass < PASSES; pass++) begin
        if (held[pass]) hold_reg[pass] <= hold_reg[pass] + 1'b1;
        if (held[pass] && hold_reg[pass] == LAST_HOLD) live_reg[pass] <= 1'b0;
        if (overdue[pass]) live_reg[pass] <= 1'b0;
      end
      if (recover_pulse && flying[next_pass_reg-1'b1]) live_reg[next_pass_reg-1'b1] <= 1'b0;

      if (enter_valid) begin
        entered_reg[enter_pass] <= 1'b1;
        hold_reg[enter_pass]    <= '0;
      end

      if (result_take) begin
        live_reg[result_pass]   <= 1'b0;
        closed_reg[result_pass] <= 1'b1;
      end

      if (start_take) begin
        live_reg[start_pass]    <= 1'b1;
        entered_reg[start_pass] <= 1'b0;
        closed_reg[start_pass]  <= 1'b0;
        before_reg[start_pass]  <= live_reg;
        for (int pass = 0; pass < PASSES; pass++) before_reg[pass][start_pass] <= 1'b0;
      end

      if (cancel_valid) begin
        live_reg[cancel_pass]   <= 1'b0;
        closed_reg[cancel_pass] <= 1'b1;
      end
    end
  end

  // ---- Starts --------------------------------------------------------------------

  start_counts_taken_starts :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> start_pass == next_pass_reg)
  else
    $error("brn_anom_link: start offered with pass %0d, expected %0d", start_pass, next_pass_reg);

  start_offered_one_tick :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |=> !start_valid)
  else $error("brn_anom_link: start offered in two ticks in a row");

  start_number_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take && outstanding_reg[start_pass] |-> age_reg[start_pass] > AGE_W'(HELD_MAX))
  else
    $error(
        "brn_anom_link: pass %0d started again while its earlier start may still end", start_pass
    );

  start_number_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) start_take |-> !live_reg[start_pass])
  else $error("brn_anom_link: pass %0d started again while it is still live", start_pass);

  // ---- Results -------------------------------------------------------------------

  result_of_started_pass :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> started_reg[result_pass])
  else $error("brn_anom_link: result offered for pass %0d, which never started", result_pass);

  result_ends_pass_once :
  assert property (@(posedge clk) disable iff (!rst_n) result_take |-> outstanding_reg[result_pass])
  else $error("brn_anom_link: result of pass %0d taken, which already ended", result_pass);

  result_in_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n) result_take |-> !overtaken_early)
  else $error("brn_anom_link: result of pass %0d taken before an older pass ended", result_pass);

  result_dropped_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && outstanding_reg[result_pass] |-> age_reg[result_pass] <= AGE_W'(HELD_MAX))
  else
    $error(
        "brn_anom_link: result of pass %0d still offered %0d ticks after its start",
        result_pass,
        age_reg[result_pass]
    );

  uncorrectable_result_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_uncorrectable |-> !result_flag && result_score == '0)
  else $error("brn_anom_link: uncorrectable result of pass %0d with flag or score", result_pass);

  flag_follows_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && outstanding_reg[result_pass] && !result_uncorrectable |->
      result_flag == (result_score >= threshold_reg[result_pass]))
  else
    $error(
        "brn_anom_link: pass %0d flag %0d for score %0d against threshold %0d",
        result_pass,
        result_flag,
        result_score,
        threshold_reg[result_pass]
    );

  result_of_held_pass :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> held[result_pass])
  else $error("brn_anom_link: result of pass %0d offered, which holds no result", result_pass);

  result_of_oldest_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (live_reg & before_reg[result_pass]) == '0)
  else $error("brn_anom_link: result of pass %0d offered while an older pass is live", result_pass);

  held_result_offered :
  assert property (@(posedge clk) disable iff (!rst_n) held != '0 && !removing_reg |-> result_valid)
  else $error("brn_anom_link: no result offered while pass results are held");

  enter_of_flying_pass :
  assert property (@(posedge clk) disable iff (!rst_n) enter_valid |-> flying[enter_pass])
  else
    $error(
        "brn_anom_link: result of pass %0d entered the buffer, which was not running", enter_pass
    );

  enter_in_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      enter_valid |-> (flying & before_reg[enter_pass]) == '0)
  else $error("brn_anom_link: result of pass %0d entered before an older running pass", enter_pass);

  pass_enters_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) overdue == '0)
  else $error("brn_anom_link: a pass made no result %0d ticks after its start", PASS_TICKS);

  // ---- Cancels -------------------------------------------------------------------

  cancel_ends_pass_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid && !outstanding_reg[cancel_pass] |-> !ended_reg[cancel_pass] ||
      ended_age_reg[cancel_pass] > AGE_W'(HELD_MAX))
  else $error("brn_anom_link: cancel of pass %0d, which already ended", cancel_pass);

  cancel_of_open_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid |-> started_reg[cancel_pass] && !closed_reg[cancel_pass])
  else
    $error(
        "brn_anom_link: cancel of pass %0d, which was taken, cancelled or never started",
        cancel_pass
    );

  // ---- Coverage ------------------------------------------------------------------

  cover_cancel_of_running_pass :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_valid && outstanding_reg[cancel_pass]);

  cover_result_overtakes_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) result_take && |overtaken);

  cover_refused_start :
  cover property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready);

endmodule
