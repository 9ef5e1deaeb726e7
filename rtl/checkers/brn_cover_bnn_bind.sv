// ============================================================================
// brn_cover_bnn_bind.sv : binds the classifier cover points
// ============================================================================

`include "brn_defs.vh"

bind brn_bnn brn_cover_bnn u_cover_bnn (
    .clk          (clk),
    .rst_n        (rst_n),
    .start_valid  (m_anom_start_valid),
    .start_ready  (m_anom_start_ready),
    .result_held  (u_seq.result_held_reg),
    .result_used  (u_seq.result_used),
    .result_kept  (u_seq.result_kept),
    .missed_valid (anom_missed_valid),
    .ue_valid     (anom_ue_valid),
    .ue_bank      (anom_ue_bank),
    .bank_ok      (bank_ok),
    .reload_paused(u_reload.reload_paused)
);
