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
    .p_read_match({
      g_lane[3].u_lane.u_filter.s7_write_reg == 4'd0 || g_lane[3].u_lane.u_filter.s7_restart_reg ||
          g_lane[3].u_lane.u_filter.upset_seen ||
          (g_lane[3].u_lane.u_filter.s7_p_base_reg == g_lane[3].u_lane.u_filter.p_vote[g_lane[3].u_lane.u_filter.s7_slot_reg] &&
           g_lane[3].u_lane.u_filter.s7_age_reg == g_lane[3].u_lane.u_filter.age_vote[g_lane[3].u_lane.u_filter.s7_slot_reg]),
      g_lane[2].u_lane.u_filter.s7_write_reg == 4'd0 || g_lane[2].u_lane.u_filter.s7_restart_reg ||
          g_lane[2].u_lane.u_filter.upset_seen ||
          (g_lane[2].u_lane.u_filter.s7_p_base_reg == g_lane[2].u_lane.u_filter.p_vote[g_lane[2].u_lane.u_filter.s7_slot_reg] &&
           g_lane[2].u_lane.u_filter.s7_age_reg == g_lane[2].u_lane.u_filter.age_vote[g_lane[2].u_lane.u_filter.s7_slot_reg]),
      g_lane[1].u_lane.u_filter.s7_write_reg == 4'd0 || g_lane[1].u_lane.u_filter.s7_restart_reg ||
          g_lane[1].u_lane.u_filter.upset_seen ||
          (g_lane[1].u_lane.u_filter.s7_p_base_reg == g_lane[1].u_lane.u_filter.p_vote[g_lane[1].u_lane.u_filter.s7_slot_reg] &&
           g_lane[1].u_lane.u_filter.s7_age_reg == g_lane[1].u_lane.u_filter.age_vote[g_lane[1].u_lane.u_filter.s7_slot_reg]),
      g_lane[0].u_lane.u_filter.s7_write_reg == 4'd0 || g_lane[0].u_lane.u_filter.s7_restart_reg ||
          g_lane[0].u_lane.u_filter.upset_seen ||
          (g_lane[0].u_lane.u_filter.s7_p_base_reg == g_lane[0].u_lane.u_filter.p_vote[g_lane[0].u_lane.u_filter.s7_slot_reg] &&
           g_lane[0].u_lane.u_filter.s7_age_reg == g_lane[0].u_lane.u_filter.age_vote[g_lane[0].u_lane.u_filter.s7_slot_reg])
    }),
    .q_read_match({
      g_lane[3].u_lane.u_filter.s10_write_reg == 4'd0 || g_lane[3].u_lane.u_filter.s10_restart_reg ||
          g_lane[3].u_lane.u_filter.upset_seen ||
          g_lane[3].u_lane.u_filter.s10_q_base_reg == g_lane[3].u_lane.u_filter.q_vote[g_lane[3].u_lane.u_filter.s10_slot_reg],
      g_lane[2].u_lane.u_filter.s10_write_reg == 4'd0 || g_lane[2].u_lane.u_filter.s10_restart_reg ||
          g_lane[2].u_lane.u_filter.upset_seen ||
          g_lane[2].u_lane.u_filter.s10_q_base_reg == g_lane[2].u_lane.u_filter.q_vote[g_lane[2].u_lane.u_filter.s10_slot_reg],
      g_lane[1].u_lane.u_filter.s10_write_reg == 4'd0 || g_lane[1].u_lane.u_filter.s10_restart_reg ||
          g_lane[1].u_lane.u_filter.upset_seen ||
          g_lane[1].u_lane.u_filter.s10_q_base_reg == g_lane[1].u_lane.u_filter.q_vote[g_lane[1].u_lane.u_filter.s10_slot_reg],
      g_lane[0].u_lane.u_filter.s10_write_reg == 4'd0 || g_lane[0].u_lane.u_filter.s10_restart_reg ||
          g_lane[0].u_lane.u_filter.upset_seen ||
          g_lane[0].u_lane.u_filter.s10_q_base_reg == g_lane[0].u_lane.u_filter.q_vote[g_lane[0].u_lane.u_filter.s10_slot_reg]
    }),
    .m_log_valid(m_log_valid),
    .m_log_ready(m_log_ready),
    .m_log_data(m_log_data),
    .log_drop_pulse(log_drop_pulse),
    .fn_uncorrectable(fn_uncorrectable),
    .init_done(init_done)
);
