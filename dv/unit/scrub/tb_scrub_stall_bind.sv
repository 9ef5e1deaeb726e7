// ============================================================================
// tb_scrub_stall_bind.sv : scrub checker without client bounds
// ============================================================================

bind brn_scrub brn_scrub_checker #(
    .CLIENT_EN    (CLIENT_EN),
    .CLIENT_BOUNDS(1'b0)
) u_scrub_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .scrub_req_valid        (scrub_req_valid),
    .scrub_req_ready        (scrub_req_ready),
    .scrub_req_addr         (scrub_req_addr),
    .scrub_rsp_valid        (scrub_rsp_valid),
    .scrub_rsp_corrected    (scrub_rsp_corrected),
    .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
    .scrub_status           (scrub_status),
    .mem_err_counts         (mem_err_counts),
    .scrub_pass_pulse       (scrub_pass_pulse),
    .scrub_slow_pulse       (scrub_slow_pulse),
    .gave_up                (gave_up),
    .recovered              (recovered)
);
