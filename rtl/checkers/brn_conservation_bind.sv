// ============================================================================
// brn_conservation_bind.sv : binds the conservation checker to the top level
// ============================================================================

`include "brn_defs.vh"

bind brn_top brn_conservation_checker u_conservation_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .boundary_pulse    (boundary_pulse),
    .cur_parity        (cur_parity),
    .created_valid     (created_valid),
    .created_parity    (created_parity),
    .created_deadtime  (created_deadtime),
    .coinc_fate_valid  (coinc_fate_valid),
    .coinc_fate_ready  (coinc_fate_ready),
    .coinc_fate_data   (coinc_fate_data),
    .bnn_fate_valid    (bnn_fate_valid),
    .bnn_fate_ready    (bnn_fate_ready),
    .bnn_fate_parity   (bnn_fate_data[`BRN_FATE_W-1]),
    .half_closed_valid (half_closed_valid),
    .half_closed_parity(half_closed_parity),
    .half_valid        (half_valid),
    .half_parity       (half_parity),
    .half_flush        (half_flush)
);
