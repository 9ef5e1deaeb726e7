// ============================================================================
// brn_shaper_delay.v : ECC delay lines of one filter lane
// ============================================================================

module brn_shaper_delay #(
    parameter V_W      = 15,
    parameter U_W      = 16,
    parameter V_ADDR_W = 8,
    parameter U_ADDR_W = 9
) (
    input  wire                clk,
    input  wire                rst_n,
    output wire                init_done,
    // Taps, two ticks after the read
    input  wire                rd_en,
    input  wire [V_ADDR_W-1:0] v_rd_addr,
    input  wire [U_ADDR_W-1:0] u_rd_addr,
    output wire [     V_W-1:0] v_tap,
    output wire                v_tap_ue,
    output wire [     U_W-1:0] u_tap,
    output wire                u_tap_ue,
    // Writes
    input  wire                v_wr_en,
    input  wire [V_ADDR_W-1:0] v_wr_addr,
    input  wire [     V_W-1:0] v_wr_data,
    input  wire                u_wr_en,
    input  wire [U_ADDR_W-1:0] u_wr_addr,
    input  wire [     U_W-1:0] u_wr_data
);

  localparam V_DEPTH = 1 << V_ADDR_W;
  localparam U_DEPTH = 1 << U_ADDR_W;

  wire                v_init;
  wire                u_init;

  /* verilator lint_off UNUSEDSIGNAL */
  // Write readiness equals init_done. Scrub and activity outputs stay open because the
  // lines are rewritten every few microseconds.
  wire                v_tap_valid;
  wire                v_tap_corrected;
  wire                v_wr_ready;
  wire                v_scrub_ready;
  wire                v_scrub_rsp_valid;
  wire [V_ADDR_W-1:0] v_scrub_rsp_addr;
  wire                v_scrub_rsp_corrected;
  wire                v_scrub_rsp_uncorrectable;
  wire                v_scrub_waiting;
  wire                v_scrub_urgent;
  wire                v_a_cs;
  wire                v_b_cs;
  wire                u_tap_valid;
  wire                u_tap_corrected;
  wire                u_wr_ready;
  wire                u_scrub_ready;
  wire                u_scrub_rsp_valid;
  wire [U_ADDR_W-1:0] u_scrub_rsp_addr;
  wire                u_scrub_rsp_corrected;
  wire                u_scrub_rsp_uncorrectable;
  wire                u_scrub_waiting;
  wire                u_scrub_urgent;
  wire                u_a_cs;
  wire                u_b_cs;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_ecc_ram_2p #(
      .DATA_W  (V_W),
      .DEPTH   (V_DEPTH),
      .ADDR_W  (V_ADDR_W),
      .SCRUB_EN(0)
  ) u_v_line (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (v_init),
      .a_rd_en                (rd_en),
      .a_rd_addr              (v_rd_addr),
      .a_rsp_valid            (v_tap_valid),
      .a_rsp_data             (v_tap),
      .a_rsp_corrected        (v_tap_corrected),
      .a_rsp_uncorrectable    (v_tap_ue),
      .s_wr_valid             (v_wr_en),
      .s_wr_ready             (v_wr_ready),
      .s_wr_addr              (v_wr_addr),
      .s_wr_data              (v_wr_data),
      .s_scrub_valid          (1'b0),
      .s_scrub_ready          (v_scrub_ready),
      .s_scrub_addr           ({V_ADDR_W{1'b0}}),
      .scrub_rsp_valid        (v_scrub_rsp_valid),
      .scrub_rsp_addr         (v_scrub_rsp_addr),
      .scrub_rsp_corrected    (v_scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(v_scrub_rsp_uncorrectable),
      .scrub_waiting          (v_scrub_waiting),
      .scrub_urgent           (v_scrub_urgent),
      .a_cs_active            (v_a_cs),
      .b_cs_active            (v_b_cs)
  );

  brn_ecc_ram_2p #(
      .DATA_W  (U_W),
      .DEPTH   (U_DEPTH),
      .ADDR_W  (U_ADDR_W),
      .SCRUB_EN(0)
  ) u_u_line (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (u_init),
      .a_rd_en                (rd_en),
      .a_rd_addr              (u_rd_addr),
      .a_rsp_valid            (u_tap_valid),
      .a_rsp_data             (u_tap),
      .a_rsp_corrected        (u_tap_corrected),
      .a_rsp_uncorrectable    (u_tap_ue),
      .s_wr_valid             (u_wr_en),
      .s_wr_ready             (u_wr_ready),
      .s_wr_addr              (u_wr_addr),
      .s_wr_data              (u_wr_data),
      .s_scrub_valid          (1'b0),
      .s_scrub_ready          (u_scrub_ready),
      .s_scrub_addr           ({U_ADDR_W{1'b0}}),
      .scrub_rsp_valid        (u_scrub_rsp_valid),
      .scrub_rsp_addr         (u_scrub_rsp_addr),
      .scrub_rsp_corrected    (u_scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(u_scrub_rsp_uncorrectable),
      .scrub_waiting          (u_scrub_waiting),
      .scrub_urgent           (u_scrub_urgent),
      .a_cs_active            (u_a_cs),
      .b_cs_active            (u_b_cs)
  );

  assign init_done = v_init && u_init;

endmodule
