// ============================================================================
// brn_anom_link_bind.sv : binds the anomaly link checker to the top level
// ============================================================================

`include "brn_defs.vh"

bind brn_top brn_anom_link_checker u_anom_link_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .start_valid    (anom_start_valid),
    .start_ready    (anom_start_ready),
    .start_pass     (anom_start_data[2*`BRN_FEATURE_W+1+:`BRN_ANOM_PASS_W]),
    .start_threshold(anom_start_data[`BRN_ANOM_START_W-1-:`BRN_ANOM_THRESH_W]),
    .result_valid   (anom_result_valid),
    .result_ready   (anom_result_ready),
    .result_data    (anom_result_data),
    .cancel_valid   (anom_cancel_valid),
    .cancel_pass    (anom_cancel_pass),
    .recover_pulse  (anom_recover_pulse),
    .enter_valid    (u_anom.result_valid),
    .enter_pass     (u_anom.result_data[`BRN_ANOM_PASS_W-1:0])
);
