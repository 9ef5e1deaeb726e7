// ============================================================================
// brn_shaper_table.v : two-bank SHAPER settings of one lane
// ============================================================================

`include "brn_defs.vh"

module brn_shaper_table #(
    parameter LANE = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    output wire                         init_done,
    // Read of both setting words of one bank, answered two ticks later
    input  wire                         rd_en,
    input  wire                         rd_bank,
    output wire                         rsp_valid,
    output wire [                  6:0] rsp_rise,
    output wire [                  5:0] rsp_flat,
    output wire [                  7:0] rsp_pileup_pre,
    output wire [                 23:0] rsp_pz,
    output wire [                 15:0] rsp_gain,
    output wire [                  5:0] rsp_shift,
    output wire                         rsp_ue,
    // Writes of word 0 to 2 of this lane
    input  wire                         wr_valid,
    input  wire                         wr_bank,
    input  wire [                  1:0] wr_word,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 31:24 are unused in every SHAPER word and ignored
    input  wire [                 31:0] wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         wr_ready,
    // Scrub client of this lane and error reports
    input  wire                         s_scrub_valid,
    output wire                         s_scrub_ready,
    input  wire [`BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                         scrub_rsp_valid,
    output wire                         scrub_rsp_corrected,
    output wire                         scrub_rsp_uncorrectable,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire [                  1:0] param_ue,
    // A word not reported before read as uncorrectable
    output wire                         ue_report
);

  localparam MEMS = 3;
  localparam DATA_W = 24;
  localparam SHAPE_W = 21;
  localparam NORM_W = 22;
  localparam LANE_WORDS = 8;

  // ---- Memories ----------------------------------------------------------------

  // Memory w holds word w of both banks. Word 3 is reserved, its writes are taken and dropped.
  wire [     DATA_W-1:0] wr_word_data = (wr_word == 2'd0) ? {3'd0, wr_data[23:16], wr_data[13:8], wr_data[6:0]} :
      (wr_word == 2'd1) ? wr_data[23:0] : {2'd0, wr_data[21:0]};
  wire [MEMS*DATA_W-1:0] mem_data;
  wire [MEMS-1:0] mem_ue;
  /* verilator lint_off UNUSEDSIGNAL */
  // The unused top bits of each word are stored as zero
  wire [DATA_W-1:0] shape_data = mem_data[0+:DATA_W];
  wire [DATA_W-1:0] norm_data = mem_data[2*DATA_W+:DATA_W];
  /* verilator lint_on UNUSEDSIGNAL */

  brn_table_2bank #(
      .MEMS        (MEMS),
      .MEM_W       (2),
      .DEPTH       (2),
      .ADDR_W      (1),
      .DATA_W      (DATA_W),
      .SCRUB_BASE  (LANE_WORDS * LANE),
      .SCRUB_SPAN  (LANE_WORDS),
      .HOLE_OWNER  (LANE == 0),
      .SCRUB_WORDS (LANE_WORDS * `BRN_NUM_LANES),
      .SCRUB_ADDR_W(`BRN_SCRUB_ADDR_W),
      .COUNT_W     (`BRN_ERR_COUNT_W),
      .MAX_WAIT    (`BRN_SCRUB_MAX_WAIT)
  ) u_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .rd_en                  (rd_en),
      .rd_addr                (rd_bank),
      .rsp_valid              (rsp_valid),
      .rsp_data               (mem_data),
      .rsp_ue                 (mem_ue),
      .wr_valid               (wr_valid && (wr_word != 2'd3)),
      .wr_ready               (wr_ready),
      .wr_mem                 (wr_word),
      .wr_addr                (wr_bank),
      .wr_data                (wr_word_data),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (s_scrub_ready),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .fn_corrected           (fn_corrected),
      .fn_uncorrectable       (fn_uncorrectable),
      .ue_report              (ue_report),
      .param_ue               (param_ue)
  );

  assign rsp_rise       = shape_data[6:0];
  assign rsp_flat       = shape_data[12:7];
  assign rsp_pileup_pre = shape_data[SHAPE_W-1:13];
  assign rsp_pz         = mem_data[DATA_W+:DATA_W];
  assign rsp_gain       = norm_data[15:0];
  assign rsp_shift      = norm_data[NORM_W-1:16];
  assign rsp_ue         = |mem_ue;

endmodule
