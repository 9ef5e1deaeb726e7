// ============================================================================
// brn_lib_bind.sv : binds the shared primitive checkers
// ============================================================================

bind brn_fifo brn_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind brn_ecc_ram_1p brn_ecc_ram_checker #(
    .ADDR_W  (ADDR_W),
    .SCRUB_EN(SCRUB_EN)
) u_ecc_ram_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .init_done              (init_done),
    .req_valid              (s_req_valid),
    .req_ready              (s_req_ready),
    .read_fire              (req_read),
    .read_addr              (s_req_addr),
    .write_fire             (req_write),
    .write_addr             (s_req_addr),
    .rsp_valid              (rsp_valid),
    .rsp_corrected          (rsp_corrected),
    .rsp_uncorrectable      (rsp_uncorrectable),
    .scrub_valid            (s_scrub_valid),
    .scrub_ready            (s_scrub_ready),
    .scrub_addr             (s_scrub_addr),
    .scrub_rsp_valid        (scrub_rsp_valid),
    .scrub_rsp_addr         (scrub_rsp_addr),
    .scrub_rsp_corrected    (scrub_rsp_corrected),
    .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
    .scrub_waiting          (scrub_waiting),
    .scrub_urgent           (scrub_urgent),
    .writeback_slot         (!s_req_valid),
    .ram_write              (ram_cs && ram_we),
    .ram_addr               (ram_addr)
);

bind brn_ecc_ram_2p brn_ecc_ram_checker #(
    .ADDR_W  (ADDR_W),
    .SCRUB_EN(SCRUB_EN)
) u_ecc_ram_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .init_done              (init_done),
    .req_valid              (s_wr_valid),
    .req_ready              (s_wr_ready),
    .read_fire              (a_read),
    .read_addr              (a_rd_addr),
    .write_fire             (wr_fire),
    .write_addr             (s_wr_addr),
    .rsp_valid              (a_rsp_valid),
    .rsp_corrected          (a_rsp_corrected),
    .rsp_uncorrectable      (a_rsp_uncorrectable),
    .scrub_valid            (s_scrub_valid),
    .scrub_ready            (s_scrub_ready),
    .scrub_addr             (s_scrub_addr),
    .scrub_rsp_valid        (scrub_rsp_valid),
    .scrub_rsp_addr         (scrub_rsp_addr),
    .scrub_rsp_corrected    (scrub_rsp_corrected),
    .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
    .scrub_waiting          (scrub_waiting),
    .scrub_urgent           (scrub_urgent),
    .writeback_slot         (!s_wr_valid),
    .ram_write              (b_cs && b_we),
    .ram_addr               (b_addr)
);
