// ============================================================================
// brn_feat_thermo_lane.v : one lane of the THERMO table
// ============================================================================

`include "brn_defs.vh"

module brn_feat_thermo_lane #(
    parameter LANE = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    output wire                         init_done,
    input  wire                         rd_en,
    input  wire                         rd_bank,
    input  wire [                3-1:0] rd_index,
    output wire                         rsp_valid,
    output wire [               18-1:0] rsp_data,
    output wire                         rsp_uncorrectable,
    input  wire                         wr_valid,
    input  wire                         wr_bank,
    input  wire [                6-1:0] wr_addr,
    input  wire [               18-1:0] wr_data,
    output wire                         wr_ready,
    // Scrub client and error reports
    input  wire                         s_scrub_valid,
    output wire                         s_scrub_ready,
    input  wire [`BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                         scrub_rsp_valid,
    output wire                         scrub_rsp_corrected,
    output wire                         scrub_rsp_uncorrectable,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire [                  1:0] param_ue
);

  // Table word w sits in lane w mod 8 at address {bank, w / 8}
  localparam [2:0] LANE_INDEX = LANE;

  wire write = wr_valid && (wr_addr[2:0] == LANE_INDEX);

  // Lane l holds client words 32 + 16 l to 47 + 16 l, and the last lane answers the words past 159
  /* verilator lint_off PINCONNECTEMPTY */
  brn_table_2bank #(
      .MEMS        (1),
      .MEM_W       (1),
      .DEPTH       (16),
      .ADDR_W      (4),
      .DATA_W      (18),
      .SCRUB_BASE  (32 + 16 * LANE),
      .SCRUB_SPAN  (16),
      .HOLE_OWNER  (LANE == 7),
      .SCRUB_WORDS (160),
      .SCRUB_ADDR_W(`BRN_SCRUB_ADDR_W),
      .COUNT_W     (`BRN_ERR_COUNT_W),
      .MAX_WAIT    (`BRN_SCRUB_MAX_WAIT)
  ) u_ram (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .rd_en                  (rd_en),
      .rd_addr                ({rd_bank, rd_index}),
      .rsp_valid              (rsp_valid),
      .rsp_data               (rsp_data),
      .rsp_ue                 (rsp_uncorrectable),
      .wr_valid               (write),
      .wr_ready               (wr_ready),
      .wr_mem                 (1'b0),
      .wr_addr                ({wr_bank, wr_addr[5:3]}),
      .wr_data                (wr_data),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (s_scrub_ready),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .fn_corrected           (fn_corrected),
      .fn_uncorrectable       (fn_uncorrectable),
      .ue_report              (),
      .param_ue               (param_ue)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
