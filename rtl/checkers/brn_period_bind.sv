// ============================================================================
// brn_period_bind.sv : binds the period checker to the top level
// ============================================================================

`include "brn_defs.vh"

bind brn_top brn_period_checker u_period_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .boundary_pulse    (boundary_pulse),
    .cur_parity        (cur_parity),
    .cur_bank          (cur_bank),
    .half_closed_valid (half_closed_valid),
    .half_closed_parity(half_closed_parity),
    .evt_valid         (evt_valid),
    .evt_ready         (evt_ready),
    .evt_bank          (evt_data[`BRN_TAG_BANK]),
    .evt_parity        (evt_data[`BRN_TAG_PARITY]),
    .feat_valid        (feat_valid),
    .feat_ready        (feat_ready),
    .feat_bank         (feat_data[`BRN_TAG_BANK]),
    .feat_parity       (feat_data[`BRN_TAG_PARITY]),
    .cfg_wr_valid      (cfg_wr_valid),
    .cfg_wr_ready      (cfg_wr_ready),
    .cfg_wr_bank       (cfg_wr_bank),
    .reload_req_valid  (reload_req_valid),
    .reload_req_ready  (reload_req_ready),
    .reload_done_valid (reload_done_valid)
);
