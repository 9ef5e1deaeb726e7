// ============================================================================
// brn_feat_thermo_lane.v : one lane of the THERMO table
// ============================================================================

module brn_feat_thermo_lane #(
    parameter LANE = 0
) (
    input  wire          clk,
    input  wire          rst_n,
    output wire          init_done,
    input  wire          rd_en,
    input  wire          rd_bank,
    input  wire [ 3-1:0] rd_index,
    output wire          rsp_valid,
    output wire [18-1:0] rsp_data,
    output wire          rsp_uncorrectable,
    input  wire          wr_valid,
    input  wire          wr_bank,
    input  wire [ 6-1:0] wr_addr,
    input  wire [18-1:0] wr_data
);

  // Table word w sits in lane w mod 8 at address {bank, w / 8}
  localparam [2:0] LANE_INDEX = LANE;

  wire write = wr_valid && (wr_addr[2:0] == LANE_INDEX);

  /* verilator lint_off PINCONNECTEMPTY */
  brn_ecc_ram_2p #(
      .DATA_W  (18),
      .DEPTH   (16),
      .ADDR_W  (4),
      .SCRUB_EN(1)
  ) u_ram (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .a_rd_en                (rd_en),
      .a_rd_addr              ({rd_bank, rd_index}),
      .a_rsp_valid            (rsp_valid),
      .a_rsp_data             (rsp_data),
      .a_rsp_corrected        (),
      .a_rsp_uncorrectable    (rsp_uncorrectable),
      .s_wr_valid             (write),
      .s_wr_ready             (),
      .s_wr_addr              ({wr_bank, wr_addr[5:3]}),
      .s_wr_data              (wr_data),
      .s_scrub_valid          (1'b0),
      .s_scrub_ready          (),
      .s_scrub_addr           (4'd0),
      .scrub_rsp_valid        (),
      .scrub_rsp_addr         (),
      .scrub_rsp_corrected    (),
      .scrub_rsp_uncorrectable(),
      .scrub_waiting          (),
      .scrub_urgent           (),
      .a_cs_active            (),
      .b_cs_active            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
