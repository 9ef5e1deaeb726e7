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
    // A word not reported before read as uncorrectable
    output wire                                    ue_report
);

  localparam LANES = `BRN_NUM_LANES;
  localparam SAMPLE_W = `BRN_SAMPLE_W;
  localparam MEMS = 2 * LANES;
  localparam ADDR_W = 3;
  localparam WORDS = 8;
  localparam LIMIT_W = 2 * SAMPLE_W;
  localparam TIMING_W = 24;
  localparam TABLE_ENTRIES = 32;
  localparam [3:0] SHIFT_MIN = 4'd4;
  localparam [3:0] SHIFT_MAX = 4'd12;
  localparam [3:0] GAP_MAX = 4'd8;

  // ---- Write decode ----------------------------------------------------------

  // Address 2c holds THRESH and REARM, 2c+1 the timing word of channel c = 4 lane + slot
  wire              table_hit = (cfg_wr_table == `BRN_TABLE_INGRESS);
  wire              addr_in_range = (cfg_wr_addr < TABLE_ENTRIES);
  wire [ADDR_W-1:0] wr_word_addr = {cfg_wr_bank, cfg_wr_addr[2:1]};
  wire [ LANES-1:0] wr_lane_hit;
  wire [  MEMS-1:0] wr_mem_hit;
  wire [  MEMS-1:0] init_flags;

  assign cfg_wr_ready = table_hit && init_done;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_hit
      localparam [1:0] LANE_ID = lane;
      assign wr_lane_hit[lane] = cfg_wr_valid && table_hit && addr_in_range &&
          (cfg_wr_addr[4:3] == LANE_ID);
      assign wr_mem_hit[2*lane] = wr_lane_hit[lane] && !cfg_wr_addr[0];
      assign wr_mem_hit[2*lane+1] = wr_lane_hit[lane] && cfg_wr_addr[0];
    end
  endgenerate

  // ---- Memories ----------------------------------------------------------------

  wire [  ADDR_W-1:0] rd_addr = {rd_bank, rd_slot};
  wire [    MEMS-1:0] mem_rsp_valid;
  wire [    MEMS-1:0] mem_rsp_ue;
  wire [    MEMS-1:0] mem_wr_ready;

  // Scrub ports are idle until the scrub unit is connected
  wire                scrub_valid = 1'b0;
  wire [  ADDR_W-1:0] scrub_addr = {ADDR_W{1'b0}};

  wire [ LIMIT_W-1:0] limit_data                   [0:LANES-1];
  wire [TIMING_W-1:0] timing_data                  [0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mem
      /* verilator lint_off UNUSEDSIGNAL */
      // Scrub and activity outputs stay open until the scrub unit is connected
      wire limit_scrub_ready;
      wire limit_scrub_rsp_valid;
      wire [ADDR_W-1:0] limit_scrub_rsp_addr;
      wire limit_scrub_rsp_corrected;
      wire limit_scrub_rsp_uncorrectable;
      wire limit_scrub_waiting;
      wire limit_scrub_urgent;
      wire limit_a_cs;
      wire limit_b_cs;
      wire limit_corrected;
      wire timing_scrub_ready;
      wire timing_scrub_rsp_valid;
      wire [ADDR_W-1:0] timing_scrub_rsp_addr;
      wire timing_scrub_rsp_corrected;
      wire timing_scrub_rsp_uncorrectable;
      wire timing_scrub_waiting;
      wire timing_scrub_urgent;
      wire timing_a_cs;
      wire timing_b_cs;
      wire timing_corrected;
      /* verilator lint_on UNUSEDSIGNAL */

      brn_ecc_ram_2p #(
          .DATA_W  (LIMIT_W),
          .DEPTH   (WORDS),
          .ADDR_W  (ADDR_W),
          .SCRUB_EN(0)
      ) u_limit_ram (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .init_done              (init_flags[2*lane]),
          .a_rd_en                (rd_en),
          .a_rd_addr              (rd_addr),
          .a_rsp_valid            (mem_rsp_valid[2*lane]),
          .a_rsp_data             (limit_data[lane]),
          .a_rsp_corrected        (limit_corrected),
          .a_rsp_uncorrectable    (mem_rsp_ue[2*lane]),
          .s_wr_valid             (wr_mem_hit[2*lane]),
          .s_wr_ready             (mem_wr_ready[2*lane]),
          .s_wr_addr              (wr_word_addr),
          .s_wr_data              ({cfg_wr_data[29:16], cfg_wr_data[13:0]}),
          .s_scrub_valid          (scrub_valid),
          .s_scrub_ready          (limit_scrub_ready),
          .s_scrub_addr           (scrub_addr),
          .scrub_rsp_valid        (limit_scrub_rsp_valid),
          .scrub_rsp_addr         (limit_scrub_rsp_addr),
          .scrub_rsp_corrected    (limit_scrub_rsp_corrected),
          .scrub_rsp_uncorrectable(limit_scrub_rsp_uncorrectable),
          .scrub_waiting          (limit_scrub_waiting),
          .scrub_urgent           (limit_scrub_urgent),
          .a_cs_active            (limit_a_cs),
          .b_cs_active            (limit_b_cs)
      );

      brn_ecc_ram_2p #(
          .DATA_W  (TIMING_W),
          .DEPTH   (WORDS),
          .ADDR_W  (ADDR_W),
          .SCRUB_EN(0)
      ) u_timing_ram (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .init_done              (init_flags[2*lane+1]),
          .a_rd_en                (rd_en),
          .a_rd_addr              (rd_addr),
          .a_rsp_valid            (mem_rsp_valid[2*lane+1]),
          .a_rsp_data             (timing_data[lane]),
          .a_rsp_corrected        (timing_corrected),
          .a_rsp_uncorrectable    (mem_rsp_ue[2*lane+1]),
          .s_wr_valid             (wr_mem_hit[2*lane+1]),
          .s_wr_ready             (mem_wr_ready[2*lane+1]),
          .s_wr_addr              (wr_word_addr),
          .s_wr_data              (cfg_wr_data[TIMING_W-1:0]),
          .s_scrub_valid          (scrub_valid),
          .s_scrub_ready          (timing_scrub_ready),
          .s_scrub_addr           (scrub_addr),
          .scrub_rsp_valid        (timing_scrub_rsp_valid),
          .scrub_rsp_addr         (timing_scrub_rsp_addr),
          .scrub_rsp_corrected    (timing_scrub_rsp_corrected),
          .scrub_rsp_uncorrectable(timing_scrub_rsp_uncorrectable),
          .scrub_waiting          (timing_scrub_waiting),
          .scrub_urgent           (timing_scrub_urgent),
          .a_cs_active            (timing_a_cs),
          .b_cs_active            (timing_b_cs)
      );
    end
  endgenerate

  assign init_done = &init_flags;

  // ---- Field decode ----------------------------------------------------------

  assign rsp_valid = &mem_rsp_valid;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_fields
      wire [3:0] shift_raw = timing_data[lane][3:0];
      wire [3:0] gap_raw = timing_data[lane][7:4];
      wire [2:0] gap_index = (gap_raw == 4'd0) ? 3'd0 : (gap_raw > GAP_MAX) ? 3'd7 :
          gap_raw[2:0] - 3'd1;

      assign rsp_thresh[lane*SAMPLE_W+:SAMPLE_W] = limit_data[lane][SAMPLE_W-1:0];
      assign rsp_rearm[lane*SAMPLE_W+:SAMPLE_W] = limit_data[lane][LIMIT_W-1:SAMPLE_W];
      assign rsp_shift[lane*4+:4] = (shift_raw < SHIFT_MIN) ? SHIFT_MIN :
          (shift_raw > SHIFT_MAX) ? SHIFT_MAX : shift_raw;
      assign rsp_gap_index[lane*3+:3] = gap_index;
      assign rsp_hold[lane*16+:16] = timing_data[lane][23:8];
      assign rsp_ue[lane] = mem_rsp_ue[2*lane] || mem_rsp_ue[2*lane+1];
    end
  endgenerate

  // ---- Uncorrectable word reporting -------------------------------------------

  // A bad word is read every four ticks until rewritten, so each word is reported once.
  // The clear after a rewrite waits two ticks, so a read issued beside the write, which
  // still returns the old word, does not report it again.
  reg  [ADDR_W-1:0] rd_addr_s1_reg;
  reg  [ADDR_W-1:0] rd_addr_s2_reg;
  reg  [ WORDS-1:0] reported_reg                        [0:MEMS-1];
  reg  [ WORDS-1:0] reported_next                       [0:MEMS-1];
  reg               ue_report_next;
  reg               ue_report_reg;
  reg  [  MEMS-1:0] wr_fire_s1_reg;
  reg  [  MEMS-1:0] wr_fire_s2_reg;
  reg  [ADDR_W-1:0] wr_addr_s1_reg;
  reg  [ADDR_W-1:0] wr_addr_s2_reg;
  wire [  MEMS-1:0] wr_fire = wr_mem_hit & mem_wr_ready;

  always @(posedge clk) begin
    rd_addr_s1_reg <= rd_addr;
    rd_addr_s2_reg <= rd_addr_s1_reg;
    wr_addr_s1_reg <= wr_word_addr;
    wr_addr_s2_reg <= wr_addr_s1_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_fire_s1_reg <= {MEMS{1'b0}};
      wr_fire_s2_reg <= {MEMS{1'b0}};
    end else begin
      wr_fire_s1_reg <= wr_fire;
      wr_fire_s2_reg <= wr_fire_s1_reg;
    end
  end

  integer mem;
  always @* begin
    ue_report_next = 1'b0;
    for (mem = 0; mem < MEMS; mem = mem + 1) begin
      reported_next[mem] = reported_reg[mem];
      if (mem_rsp_ue[mem] && !reported_reg[mem][rd_addr_s2_reg]) begin
        ue_report_next = 1'b1;
        reported_next[mem][rd_addr_s2_reg] = 1'b1;
      end
      if (wr_fire_s2_reg[mem]) reported_next[mem][wr_addr_s2_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ue_report_reg <= 1'b0;
      for (mem = 0; mem < MEMS; mem = mem + 1) reported_reg[mem] <= {WORDS{1'b0}};
    end else begin
      ue_report_reg <= ue_report_next;
      for (mem = 0; mem < MEMS; mem = mem + 1) reported_reg[mem] <= reported_next[mem];
    end
  end

  assign ue_report = ue_report_reg;

endmodule
