// ============================================================================
// brn_cover_sel_bind.sv : binds the rail cover points
// ============================================================================

bind brn_sel brn_cover_sel u_cover_sel (
    .clk(clk),
    .rst_n(rst_n),
    .state({
      g_rail[3].u_rail.state_q,
      g_rail[2].u_rail.state_q,
      g_rail[1].u_rail.state_q,
      g_rail[0].u_rail.state_q
    }),
    .rail_en_req(rail_en_req),
    .trip_pulse(trip_pulse),
    .acquire_fail_pulse({
      g_rail[3].u_rail.acquire_fail_pulse,
      g_rail[2].u_rail.acquire_fail_pulse,
      g_rail[1].u_rail.acquire_fail_pulse,
      g_rail[0].u_rail.acquire_fail_pulse
    })
);
