// ============================================================================
// brn_ingress_bind.sv : binds the ingress checker
// ============================================================================

bind brn_ingress brn_ingress_checker #(
    .LATENCY(LATENCY)
) u_ingress_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .adc_frame       (adc_frame),
    .local_tick      (local_tick),
    .cur_bank        (cur_bank),
    .cur_parity      (cur_parity),
    .processing_en   (processing_en),
    .cfg_wr_table    (cfg_wr_table),
    .cfg_wr_ready    (cfg_wr_ready),
    .smp_valid       (smp_valid),
    .smp_slot        (smp_slot),
    .smp_trigger     (smp_trigger),
    .smp_tag         (smp_tag),
    .trig_valid      (trig_valid),
    .trig_slot       (trig_slot),
    .trig_tag        (trig_tag),
    .m_log_valid     (m_log_valid),
    .m_log_ready     (m_log_ready),
    .m_log_data      (m_log_data),
    .log_drop_pulse  (log_drop_pulse),
    .fn_uncorrectable(fn_uncorrectable),
    .init_done       (init_done)
);
