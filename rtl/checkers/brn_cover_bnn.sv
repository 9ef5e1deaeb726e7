// ============================================================================
// brn_cover_bnn.sv : cover points of the classifier's anomaly link
// ============================================================================

`include "brn_defs.vh"

module brn_cover_bnn (
    input logic       clk,
    input logic       rst_n,
    input logic       start_valid,
    input logic       start_ready,
    input logic       result_held,
    input logic       result_used,
    input logic       result_kept,
    input logic       missed_valid,
    input logic       ue_valid,
    input logic       ue_bank,
    input logic [1:0] bank_ok,
    input logic [1:0] reload_paused
);

  // ---- Anomaly link -------------------------------------------------------------

  c_anom_start_refused :
  cover property (@(posedge clk) rst_n && start_valid && !start_ready);
  c_anom_older_result_dropped :
  cover property (@(posedge clk) rst_n && result_held && !result_used && !result_kept);
  c_anom_result_missing :
  cover property (@(posedge clk) rst_n && missed_valid);
  c_anom_report_dropped_waiting :
  cover property (@(posedge clk) rst_n && ue_valid && bank_ok[ue_bank] && reload_paused[ue_bank]);

endmodule
