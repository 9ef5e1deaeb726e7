// ============================================================================
// brn_hist_conservation_bind.sv : binds the histogram conservation checker
// ============================================================================

`include "brn_defs.vh"

bind brn_hist brn_hist_conservation_checker u_hist_conservation_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .boundary_pulse    (boundary_pulse),
    .cur_parity        (cur_parity),
    .half_closed_valid (half_closed_valid),
    .half_closed_parity(half_closed_parity),
    .m_half_flush      (m_half_flush),
    .s_coinc_fate_valid(s_coinc_fate_valid),
    .s_coinc_fate_ready(s_coinc_fate_ready),
    .s_coinc_fate_data (s_coinc_fate_data),
    .s_bnn_fate_valid  (s_bnn_fate_valid),
    .s_bnn_fate_ready  (s_bnn_fate_ready),
    .s_bnn_fate_data   (s_bnn_fate_data),
    .counting          (counting),
    .link_grant        (grant[3:2]),
    .issue_valid       (issue_valid),
    .issue_ok          (issue_ok),
    .issue_addr        (issue_addr),
    .issue_amount      (issue_amount),
    .issue_clear       (issue_clear),
    .ue_valid          (ue_valid),
    .ue_addr           (ue_addr),
    .clear_valid       (u_pipe.c_valid_reg && u_pipe.c_clear_reg),
    .clear_addr        (u_pipe.c_addr_reg),
    .clear_value       (u_pipe.base_value)
);
