// ============================================================================
// brn_cover_sys_bind.sv : binds the register meeting cover points
// ============================================================================

bind brn_sys brn_cover_sys u_cover_sys (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .wr_error(wr_error),
    .wr_index(wr_index),
    .wr_data(wr_data[9:0]),
    .rd_valid(rd_valid),
    .rd_index(rd_index),
    .irq_set(irq_set),
    .pps_edge(u_time.pps_edge),
    .pps_jump(pps_jump),
    .time_loaded(time_loaded),
    .processing_en(processing_en),
    .gate_request(gate_request),
    .wdog_kick(wdog_kick),
    .wdog_expire(wdog_expire),
    .drop_count(drop_count),
    .second_tick(second_tick),
    .hk_skip_pulse(hk_skip_pulse),
    .cfg_busy(cfg_busy),
    .upl_cmd_valid(upl_cmd_valid),
    .upl_cmd_accept(upl_cmd_accept),
    .upload_status(upload_status[3:0])
);
