// ============================================================================
// brn_cover_top_bind.sv : binds the corner-case cover points
// ============================================================================

bind brn_top brn_cover_top u_cover_top (
    .clk(clk),
    .rst_n(rst_n),
    .local_tick(local_tick),
    .processing_en(processing_en),
    .boundary_pulse(boundary_pulse),
    .evt_valid(evt_valid),
    .bnn_busy(bnn_busy),
    .weight_ue_pulse(weight_ue_pulse),
    .classifier_paused(classifier_paused),
    .swap_pending(u_sys.swap_pending),
    .trip_pulse(u_sel.trip_pulse),
    .rail_dead_pulse(rail_dead_pulse),
    .swap_set_valid(swap_set_valid),
    .activate_ready(activate_ready),
    .reload_req_valid(reload_req_valid),
    .reload_req_ready(reload_req_ready),
    .reload_req_region(reload_req_region),
    .cnt_valid(cnt_valid),
    .cnt_ready(cnt_ready),
    .cnt_invalid(cnt_invalid),
    .mem_fn_corrected(mem_fn_corrected),
    .mem_fn_uncorrectable(mem_fn_uncorrectable),
    .log_valid(log_valid),
    .log_ready(log_ready),
    .log_data(log_data)
);
