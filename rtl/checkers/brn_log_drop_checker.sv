// ============================================================================
// brn_log_drop_checker.sv : lost-entry count assertions for brn_log_drop
// ============================================================================

module brn_log_drop_checker #(
    parameter int COUNT_W = 6,
    parameter int LOST_W  = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ LOST_W-1:0] lost,
    input logic [COUNT_W-1:0] drop_pending,
    input logic               log_drop_pulse
);

  localparam int unsigned FULL = (1 << COUNT_W) - 1;

  // ---- Parameters ------------------------------------------------------------

  if (LOST_W > COUNT_W) begin : g_bad_width
    initial $error("brn_log_drop: LOST_W %0d wider than COUNT_W %0d", LOST_W, COUNT_W);
  end

  // ---- Expected count ----------------------------------------------------------

  int unsigned expected;

  always_comb begin
    expected = int'(drop_pending) + int'(lost);
    if (drop_pending != '0) expected = expected - 1;
    if (expected > FULL) expected = FULL;
  end

  // ---- Rules -----------------------------------------------------------------

  pulse_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) log_drop_pulse == (drop_pending != '0))
  else $error("brn_log_drop: pulse %0d with %0d pending", log_drop_pulse, drop_pending);

  count_follows_losses :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> drop_pending == COUNT_W'($past(
      expected
  )))
  else $error("brn_log_drop: count %0d, expected %0d", drop_pending, $past(expected));

endmodule
