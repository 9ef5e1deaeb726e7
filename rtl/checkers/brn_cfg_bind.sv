// ============================================================================
// brn_cfg_bind.sv : binds the configuration engine checker
// ============================================================================

`include "brn_defs.vh"

bind brn_cfg brn_cfg_checker u_cfg_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .busy             (busy),
    .state            (u_jobs.state_reg),
    .cfg_wr_valid     (cfg_wr_valid),
    .cfg_wr_ready     (cfg_wr_ready),
    .cfg_wr_bank      (cfg_wr_bank),
    .cfg_wr_table     (cfg_wr_table),
    .cfg_wr_addr      (cfg_wr_addr),
    .cfg_wr_data      (cfg_wr_data),
    .m_log_valid      (m_log_valid),
    .m_log_ready      (m_log_ready),
    .m_log_data       (m_log_data),
    .activate_valid   (activate_valid),
    .activate_ready   (activate_ready),
    .activate_bank    (activate_bank),
    .activate_safe    (activate_safe),
    .swap_set_valid   (swap_set_valid),
    .swap_clear_valid (swap_clear_valid),
    .reload_pending   (reload_pending),
    .reload_done_valid(reload_done_valid),
    .boot_done        (boot_status[9]),
    .spi_sclk         (spi_sclk),
    .spi_cs_n         (spi_cs_n),
    .spi_mosi         (spi_mosi),
    .seq_fifo_count   (u_seq.fifo_count),
    .seq_pending      (u_seq.pending_reg),
    .seq_fifo_push    (u_seq.fifo_in_valid),
    .seq_fifo_room    (u_seq.fifo_in_ready),
    .parse_byte_valid (data_valid),
    .parse_byte_ready (data_ready),
    .parse_byte       (data_byte),
    .cfg_busy         (cfg_busy),
    .upl_cmd_accept   (upl_cmd_accept),
    .upload_busy      (upload_busy),
    .upload_done_pulse(upload_done_pulse),
    .upload_command   (upload_status[`BRN_UPL_ST_COMMAND]),
    .upload_running   (upload_status[`BRN_UPL_ST_BUSY]),
    .pb_req_valid     (pb_req_valid),
    .pb_req_we        (pb_req_we)
);
