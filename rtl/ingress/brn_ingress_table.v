// ============================================================================
// brn_ingress_table.v : two-bank INGRESS parameter table with ECC
// ============================================================================

`include "brn_defs.vh"

module brn_ingress_table (
    input  wire                                    clk,
    input  wire                                    rst_n,
    output wire                                    init_done,
    // Read of one slot for all lanes, answered two ticks later
    input  wire                                    rd_en,
    input  wire                                    rd_bank,
    input  wire [                 `BRN_LANE_W-1:0] rd_slot,
    output wire                                    rsp_valid,
    output wire [`BRN_NUM_LANES*`BRN_SAMPLE_W-1:0] rsp_thresh,
    output wire [`BRN_NUM_LANES*`BRN_SAMPLE_W-1:0] rsp_rearm,
    output wire [            `BRN_NUM_LANES*4-1:0] rsp_shift,
    output wire [            `BRN_NUM_LANES*3-1:0] rsp_gap_index,
    output wire [           `BRN_NUM_LANES*16-1:0] rsp_hold,
    output wire [              `BRN_NUM_LANES-1:0] rsp_ue,
    // Configuration writes
    input  wire                                    cfg_wr_valid,
    output wire                                    cfg_wr_ready,
    input  wire                                    cfg_wr_bank,
    input  wire [            `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [             `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 31:30 of both words are unused in the table and ignored
    input  wire [             `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // Scrub client and error reports
    input  wire                                    s_scrub_valid,
    output wire                                    s_scrub_ready,
    input  wire [           `BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                                    scrub_rsp_valid,
    output wire                                    scrub_rsp_corrected,
    output wire                                    scrub_rsp_uncorrectable,
    output wire [            `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [            `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire [                             1:0] param_ue,
    // A word not reported before read as uncorrectable
    output wire                                    ue_report,
    output wire [              `BRN_ERR_COUNT_W:0] ue_count
);

  localparam LANES = `BRN_NUM_LANES;
  localparam SAMPLE_W = `BRN_SAMPLE_W;
  localparam ADDR_W = 3;
  localparam WORDS = 8;
  localparam LIMIT_W = 2 * SAMPLE_W;
  localparam COUNT_W = `BRN_ERR_COUNT_W;
  localparam TIMING_W = 24;
  localparam TABLE_ENTRIES = 32;
  localparam [3:0] SHIFT_MIN = 4'd4;
  localparam [3:0] SHIFT_MAX = 4'd12;
  localparam [3:0] GAP_MAX = 4'd8;

  // ---- Write decode ----------------------------------------------------------

  // Address 2c holds THRESH and REARM, 2c+1 the timing word of channel c = 4 lane + slot
  wire              table_hit = (cfg_wr_table == `BRN_TABLE_INGRESS);
  wire              addr_in_range = (cfg_wr_addr < TABLE_ENTRIES);
  wire              wr_valid = cfg_wr_valid && table_hit && addr_in_range;
  wire [ADDR_W-1:0] wr_word_addr = {cfg_wr_bank, cfg_wr_addr[2:1]};
  wire [       1:0] wr_lane = cfg_wr_addr[4:3];
  wire              limit_wr_ready;
  wire              timing_wr_ready;

  assign cfg_wr_ready = table_hit && limit_wr_ready && timing_wr_ready;

  // ---- Memories ----------------------------------------------------------------

  // Limits of lane l are memory l of the first table, timing words of the second
  wire [ LANES*LIMIT_W-1:0] limit_data;
  wire [LANES*TIMING_W-1:0] timing_data;
  wire [         LANES-1:0] limit_ue;
  wire [         LANES-1:0] timing_ue;
  wire [               1:0] init_flags;
  wire [               1:0] valid_flags;
  wire [               1:0] scrub_ready;
  wire [               1:0] scrub_valid;
  wire [               1:0] scrub_corrected;
  wire [               1:0] scrub_ue;
  wire [     2*COUNT_W-1:0] corrected_counts;
  wire [     2*COUNT_W-1:0] ue_counts;
  wire [               1:0] ue_reports;
  wire [               3:0] param_ue_flags;

  brn_table_2bank #(
      .MEMS        (LANES),
      .MEM_W       (2),
      .DEPTH       (WORDS),
      .ADDR_W      (ADDR_W),
      .DATA_W      (LIMIT_W),
      .SCRUB_BASE  (0),
      .HOLE_OWNER  (0),
      .SCRUB_WORDS (2 * LANES * WORDS),
      .SCRUB_ADDR_W(`BRN_SCRUB_ADDR_W),
      .COUNT_W     (`BRN_ERR_COUNT_W),
      .MAX_WAIT    (`BRN_SCRUB_MAX_WAIT)
  ) u_limits (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_flags[0]),
      .rd_en                  (rd_en),
      .rd_addr                ({rd_bank, rd_slot}),
      .rsp_valid              (valid_flags[0]),
      .rsp_data               (limit_data),
      .rsp_ue                 (limit_ue),
      .wr_valid               (wr_valid && !cfg_wr_addr[0]),
      .wr_ready               (limit_wr_ready),
      .wr_mem                 (wr_lane),
      .wr_addr                (wr_word_addr),
      .wr_data                ({cfg_wr_data[29:16], cfg_wr_data[13:0]}),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (scrub_ready[0]),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_valid[0]),
      .scrub_rsp_corrected    (scrub_corrected[0]),
      .scrub_rsp_uncorrectable(scrub_ue[0]),
      .fn_corrected           (corrected_counts[0+:COUNT_W]),
      .fn_uncorrectable       (ue_counts[0+:COUNT_W]),
      .ue_report              (ue_reports[0]),
      .param_ue               (param_ue_flags[1:0])
  );

  brn_table_2bank #(
      .MEMS        (LANES),
      .MEM_W       (2),
      .DEPTH       (WORDS),
      .ADDR_W      (ADDR_W),
      .DATA_W      (TIMING_W),
      .SCRUB_BASE  (LANES * WORDS),
      .HOLE_OWNER  (1),
      .SCRUB_WORDS (2 * LANES * WORDS),
      .SCRUB_ADDR_W(`BRN_SCRUB_ADDR_W),
      .COUNT_W     (`BRN_ERR_COUNT_W),
      .MAX_WAIT    (`BRN_SCRUB_MAX_WAIT)
  ) u_timing (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_flags[1]),
      .rd_en                  (rd_en),
      .rd_addr                ({rd_bank, rd_slot}),
      .rsp_valid              (valid_flags[1]),
      .rsp_data               (timing_data),
      .rsp_ue                 (timing_ue),
      .wr_valid               (wr_valid && cfg_wr_addr[0]),
      .wr_ready               (timing_wr_ready),
      .wr_mem                 (wr_lane),
      .wr_addr                (wr_word_addr),
      .wr_data                (cfg_wr_data[TIMING_W-1:0]),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (scrub_ready[1]),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_valid[1]),
      .scrub_rsp_corrected    (scrub_corrected[1]),
      .scrub_rsp_uncorrectable(scrub_ue[1]),
      .fn_corrected           (corrected_counts[COUNT_W+:COUNT_W]),
      .fn_uncorrectable       (ue_counts[COUNT_W+:COUNT_W]),
      .ue_report              (ue_reports[1]),
      .param_ue               (param_ue_flags[3:2])
  );

  assign init_done = &init_flags;
  assign rsp_valid = &valid_flags;
  assign s_scrub_ready = |scrub_ready;
  assign scrub_rsp_valid = |scrub_valid;
  assign scrub_rsp_corrected = |scrub_corrected;
  assign scrub_rsp_uncorrectable = |scrub_ue;
  assign fn_corrected = saturated_sum(
      corrected_counts[0+:COUNT_W], corrected_counts[COUNT_W+:COUNT_W]
  );
  assign fn_uncorrectable = saturated_sum(ue_counts[0+:COUNT_W], ue_counts[COUNT_W+:COUNT_W]);
  assign ue_report = |ue_reports;
  assign ue_count = {1'b0, ue_counts[0+:COUNT_W]} + {1'b0, ue_counts[COUNT_W+:COUNT_W]};
  assign param_ue = param_ue_flags[1:0] | param_ue_flags[3:2];

  function [COUNT_W-1:0] saturated_sum;
    input [COUNT_W-1:0] first;
    input [COUNT_W-1:0] second;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, first} + {1'b0, second};
      saturated_sum = sum[COUNT_W] ? {COUNT_W{1'b1}} : sum[COUNT_W-1:0];
    end
  endfunction

  // ---- Field decode ----------------------------------------------------------

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_fields
      wire [TIMING_W-1:0] timing_word = timing_data[lane*TIMING_W+:TIMING_W];
      wire [3:0] shift_raw = timing_word[3:0];
      wire [3:0] gap_raw = timing_word[7:4];
      wire [         2:0] gap_index = (gap_raw == 4'd0) ? 3'd0 : (gap_raw > GAP_MAX) ? 3'd7 :
          gap_raw[2:0] - 3'd1;

      assign rsp_thresh[lane*SAMPLE_W+:SAMPLE_W] = limit_data[lane*LIMIT_W+:SAMPLE_W];
      assign rsp_rearm[lane*SAMPLE_W+:SAMPLE_W] = limit_data[lane*LIMIT_W+SAMPLE_W+:SAMPLE_W];
      assign rsp_shift[lane*4+:4] = (shift_raw < SHIFT_MIN) ? SHIFT_MIN :
          (shift_raw > SHIFT_MAX) ? SHIFT_MAX : shift_raw;
      assign rsp_gap_index[lane*3+:3] = gap_index;
      assign rsp_hold[lane*16+:16] = timing_word[23:8];
      assign rsp_ue[lane] = limit_ue[lane] || timing_ue[lane];
    end
  endgenerate

endmodule
