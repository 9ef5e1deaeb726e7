// ============================================================================
// brn_log_drop_bind.sv : binds the lost-entry count checker
// ============================================================================

bind brn_log_drop brn_log_drop_checker #(
    .COUNT_W(COUNT_W),
    .LOST_W (LOST_W)
) u_log_drop_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .lost          (lost),
    .drop_pending  (drop_pending),
    .log_drop_pulse(log_drop_pulse)
);
