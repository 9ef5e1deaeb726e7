// ============================================================================
// brn_cover_cfg_bind.sv : binds the configuration engine cover points
// ============================================================================

bind brn_cfg brn_cover_cfg u_cover_cfg (
    .clk(clk_free),
    .rst_n(rst_n),
    .cfg_busy(cfg_busy),
    .reboot_req(reboot_req),
    .reload_req_valid(reload_req_valid),
    .reload_req_ready(reload_req_ready),
    .reload_done_valid(reload_done_valid),
    .reload_done_ok(reload_done_ok),
    .upl_cmd_valid(upl_cmd_valid),
    .upl_cmd_op(upl_cmd_op),
    .upl_cmd_accept(upl_cmd_accept),
    .upload_busy(upload_busy),
    .pb_req_valid(pb_req_valid),
    .pb_req_ready(pb_req_ready),
    .s_scrub_valid(s_scrub_valid),
    .s_scrub_ready(s_scrub_ready),
    .m_log_valid(m_log_valid),
    .m_log_ready(m_log_ready),
    .m_log_code(m_log_data[31:24]),
    .m_log_source(m_log_data[1:0])
);
