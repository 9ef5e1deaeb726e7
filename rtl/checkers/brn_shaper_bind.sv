// ============================================================================
// brn_shaper_bind.sv : binds the shaper checker
// ============================================================================

bind brn_shaper brn_shaper_checker u_shaper_checker (
    .clk(clk),
    .rst_n(rst_n),
    .smp_valid(smp_valid),
    .smp_slot(smp_slot),
    .smp_trigger(smp_trigger),
    .cfg_wr_table(cfg_wr_table),
    .cfg_wr_ready(cfg_wr_ready),
    .pk_valid(pk_valid),
    .pk_channel(pk_channel),
    .pk_height(pk_height),
    .pk_pileup(pk_pileup),
    .queue_push({
      g_lane[3].u_lane.norm_valid,
      g_lane[2].u_lane.norm_valid,
      g_lane[1].u_lane.norm_valid,
      g_lane[0].u_lane.norm_valid
    }),
    .queue_ready({
      g_lane[3].u_lane.queue_in_ready,
      g_lane[2].u_lane.queue_in_ready,
      g_lane[1].u_lane.queue_in_ready,
      g_lane[0].u_lane.queue_in_ready
    }),
    .m_log_valid(m_log_valid),
    .m_log_ready(m_log_ready),
    .m_log_data(m_log_data),
    .log_drop_pulse(log_drop_pulse),
    .init_done(init_done)
);
