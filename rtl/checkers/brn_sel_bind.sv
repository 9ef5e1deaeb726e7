// ============================================================================
// brn_sel_bind.sv : binds the latch-up supervisor checker
// ============================================================================

bind brn_sel brn_sel_checker u_sel_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sense_strobe(sense_strobe),
    .sense_rail(sense_rail),
    .sense_data(sense_data),
    .rail_en_req(rail_en_req),
    .chan_en_req(chan_en_req),
    .rail_delta(rail_delta),
    .rail_chmask(rail_chmask),
    .rail_tol(rail_tol),
    .rail_en(rail_en),
    .chan_en(chan_en),
    .latchup_mask(latchup_mask),
    .rail_status(rail_status),
    .rail_dead_pulse(rail_dead_pulse),
    .m_log_valid(m_log_valid),
    .m_log_ready(m_log_ready),
    .m_log_data(m_log_data),
    .state({
      g_rail[3].u_rail.state_q,
      g_rail[2].u_rail.state_q,
      g_rail[1].u_rail.state_q,
      g_rail[0].u_rail.state_q
    }),
    .masked({
      g_rail[3].u_rail.masked_q,
      g_rail[2].u_rail.masked_q,
      g_rail[1].u_rail.masked_q,
      g_rail[0].u_rail.masked_q
    }),
    .baseline({
      g_rail[3].u_rail.baseline,
      g_rail[2].u_rail.baseline,
      g_rail[1].u_rail.baseline,
      g_rail[0].u_rail.baseline
    }),
    .outstanding({
      g_rail[3].u_rail.outstanding_q,
      g_rail[2].u_rail.outstanding_q,
      g_rail[1].u_rail.outstanding_q,
      g_rail[0].u_rail.outstanding_q
    }),
    .over_count({
      g_rail[3].u_rail.over_q,
      g_rail[2].u_rail.over_q,
      g_rail[1].u_rail.over_q,
      g_rail[0].u_rail.over_q
    })
);
