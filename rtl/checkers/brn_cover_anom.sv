// ============================================================================
// brn_cover_anom.sv : cover points of the anomaly network
// ============================================================================

`include "brn_defs.vh"

module brn_cover_anom (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        classifier_start,
    input logic                        start_enable,
    input logic                        result_used,
    input logic                        cancel_valid,
    input logic                        finish_done,
    input logic                        finish_failed,
    input logic                        finish_anom_ue,
    input logic                        ue_valid,
    input logic                        ue_from_pass,
    input logic [`BRN_ERR_COUNT_W-1:0] fn_corrected,
    input logic                        scrub_rsp_valid,
    input logic                        scrub_rsp_corrected,
    input logic                        writeback_fire,
    input logic                        anomalous_write
);

  // ---- Classifier link rules --------------------------------------------------

  c_anom_enable_clear :
  cover property (@(posedge clk) rst_n && classifier_start && !start_enable);
  c_anom_cancel :
  cover property (@(posedge clk) rst_n && cancel_valid);
  c_anom_result_taken :
  cover property (@(posedge clk) rst_n && result_used);

  // ---- Anomaly memory errors --------------------------------------------------

  c_anom_pass_ue_reported :
  cover property (@(posedge clk) rst_n && ue_valid && ue_from_pass);
  c_anom_pass_ue_reload_fate :
  cover property (@(posedge clk) rst_n && finish_done && finish_anom_ue && !finish_failed);
  c_anom_scrub_ue_reported :
  cover property (@(posedge clk) rst_n && ue_valid && !ue_from_pass);
  c_anom_corrected_counted :
  cover property (@(posedge clk) rst_n && (|fn_corrected || (scrub_rsp_valid && scrub_rsp_corrected)));
  c_anom_corrected_written_back :
  cover property (@(posedge clk) rst_n && writeback_fire);

  // ---- Flagged events ---------------------------------------------------------

  c_anom_anomalous_counted :
  cover property (@(posedge clk) rst_n && anomalous_write);

endmodule
