// ============================================================================
// brn_coinc_bind.sv : binds the coincidence unit checker
// ============================================================================

bind brn_coinc brn_coinc_checker #(
    .INGRESS_LATENCY(INGRESS_LATENCY),
    .NUM_SLOTS      (NUM_SLOTS)
) u_coinc_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .local_tick       (local_tick),
    .trig_valid       (trig_valid),
    .trig_time        (trig_tag[31:0]),
    .pk_valid         (pk_valid),
    .pk_channel       (pk_channel),
    .cfg_wr_ready     (cfg_wr_ready),
    .cfg_wr_table     (cfg_wr_table),
    .m_evt_valid      (m_evt_valid),
    .m_evt_ready      (m_evt_ready),
    .m_evt_data       (m_evt_data),
    .m_fate_valid     (m_fate_valid),
    .m_fate_ready     (m_fate_ready),
    .m_fate_data      (m_fate_data),
    .m_log_valid      (m_log_valid),
    .m_log_ready      (m_log_ready),
    .m_log_data       (m_log_data),
    .created_valid    (created_valid),
    .created_parity   (created_parity),
    .created_deadtime (created_deadtime),
    .holds_parity     (holds_parity),
    .slot_free        (slot_free),
    .slot_open        (slot_open),
    .slot_is_event    (slot_is_event),
    .slot_is_fate     (slot_is_fate),
    .slot_fate_flat   (slot_fate_flat),
    .slot_parity      (slot_parity),
    .slot_match_flat  (slot_match_flat),
    .alloc_onehot     (alloc_onehot),
    .join_flat        (join_flat),
    .decide           (decide),
    .tracker_open     (tracker_open),
    .tracker_open_now (tracker_open_now),
    .reload_count_flat(reload_count_flat)
);
