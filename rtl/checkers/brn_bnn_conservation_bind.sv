// ============================================================================
// brn_bnn_conservation_bind.sv : binds the classifier conservation checker
// ============================================================================

`include "brn_defs.vh"

bind brn_bnn brn_bnn_conservation_checker u_bnn_conservation_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .busy         (busy),
    .s_feat_valid (s_feat_valid),
    .s_feat_ready (s_feat_ready),
    .s_feat_parity(s_feat_data[`BRN_TAG_PARITY]),
    .m_fate_valid (m_fate_valid),
    .m_fate_ready (m_fate_ready),
    .m_fate_data  (m_fate_data)
);
