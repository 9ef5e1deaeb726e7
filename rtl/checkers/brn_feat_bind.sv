// ============================================================================
// brn_feat_bind.sv : binds the feature checker
// ============================================================================

bind brn_feat brn_feat_checker u_feat_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .busy           (busy),
    .s_evt_valid    (s_evt_valid),
    .s_evt_ready    (s_evt_ready),
    .s_evt_data     (s_evt_data),
    .m_feat_valid   (m_feat_valid),
    .m_feat_ready   (m_feat_ready),
    .m_feat_data    (m_feat_data),
    .m_feat_table_ue(m_feat_table_ue),
    .cfg_wr_valid   (cfg_wr_valid),
    .cfg_wr_ready   (cfg_wr_ready),
    .cfg_wr_table   (cfg_wr_table),
    .cfg_wr_addr    (cfg_wr_addr),
    .cfg_wr_data    (cfg_wr_data),
    .read_issue     (read_issue),
    .product_valid  (product_valid_reg)
);
