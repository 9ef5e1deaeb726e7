// ============================================================================
// brn_netmem_bind.sv : binds the network memory checker
// ============================================================================

bind brn_bnn_netmem brn_netmem_checker #(
    .ADDR_W(ADDR_W)
) u_netmem_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .init_done              (init_done),
    .read_addr              (s_read_addr),
    .rsp_corrected          (rsp_corrected),
    .write_fire             (write_fire),
    .write_addr             (s_write_addr),
    .scrub_fire             (scrub_fire),
    .scrub_addr             (s_scrub_addr),
    .scrub_rsp_valid        (scrub_rsp_valid),
    .scrub_rsp_corrected    (scrub_rsp_corrected),
    .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
    .scrub_rsp_addr         (scrub_rsp_addr),
    .side_slot              (side_slot),
    .ram_write              (ram_cs && ram_we),
    .ram_addr               (ram_addr)
);
