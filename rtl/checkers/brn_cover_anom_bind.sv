// ============================================================================
// brn_cover_anom_bind.sv : binds the anomaly network cover points
// ============================================================================

`include "brn_defs.vh"

bind brn_top brn_cover_anom u_cover_anom (
    .clk                (clk),
    .rst_n              (rst_n),
    .classifier_start   (u_bnn.u_seq.start),
    .start_enable       (u_bnn.u_seq.staged_anom_enable_reg),
    .result_used        (u_bnn.u_seq.result_used),
    .cancel_valid       (anom_cancel_valid),
    .finish_done        (u_bnn.u_seq.finish_done),
    .finish_failed      (u_bnn.u_seq.finish_failed_reg),
    .finish_anom_ue     (u_bnn.u_seq.anom_ue),
    .ue_valid           (anom_ue_valid),
    .ue_from_pass       (anom_ue_from_pass),
    .fn_corrected       (u_anom.fn_corrected),
    .scrub_rsp_valid    (u_anom.scrub_rsp_valid),
    .scrub_rsp_corrected(u_anom.scrub_rsp_corrected),
    .writeback_fire     (u_anom.u_anommem.writeback_fire),
    .anomalous_write    (u_hist.bnn_done && u_hist.bnn_second_reg)
);
