// ============================================================================
// brn_shaper_table.v : two-bank SHAPER settings of one lane
// ============================================================================

`include "brn_defs.vh"

module brn_shaper_table (
    input  wire        clk,
    input  wire        rst_n,
    output wire        init_done,
    // Read of both setting words of one bank, answered two ticks later
    input  wire        rd_en,
    input  wire        rd_bank,
    output wire        rsp_valid,
    output wire [ 6:0] rsp_rise,
    output wire [ 5:0] rsp_flat,
    output wire [ 7:0] rsp_pileup_pre,
    output wire [23:0] rsp_pz,
    output wire [15:0] rsp_gain,
    output wire [ 5:0] rsp_shift,
    output wire        rsp_ue,
    // Writes of word 0 to 2 of this lane
    input  wire        wr_valid,
    input  wire        wr_bank,
    input  wire [ 1:0] wr_word,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 31:24 are unused in every SHAPER word and ignored
    input  wire [31:0] wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // A word not reported before read as uncorrectable
    output wire        ue_report
);

  localparam MEMS = 3;
  localparam SHAPE_W = 21;
  localparam PZ_W = 24;
  localparam NORM_W = 22;

  // ---- Write data per word -------------------------------------------------------

  wire [SHAPE_W-1:0] shape_wdata = {wr_data[23:16], wr_data[13:8], wr_data[6:0]};
  wire [   PZ_W-1:0] pz_wdata = wr_data[23:0];
  wire [ NORM_W-1:0] norm_wdata = wr_data[21:0];
  wire [   MEMS-1:0] wr_hit;
  wire [   MEMS-1:0] wr_ready;
  wire [   MEMS-1:0] mem_init;
  wire [   MEMS-1:0] mem_rsp_valid;
  wire [   MEMS-1:0] mem_rsp_ue;
  wire [SHAPE_W-1:0] shape_data;
  wire [   PZ_W-1:0] pz_data;
  wire [ NORM_W-1:0] norm_data;

  // Word 3 is reserved, its writes are taken and dropped
  assign wr_hit[0] = wr_valid && (wr_word == 2'd0);
  assign wr_hit[1] = wr_valid && (wr_word == 2'd1);
  assign wr_hit[2] = wr_valid && (wr_word == 2'd2);

  // Scrub ports are idle until the scrub unit is connected
  wire scrub_valid = 1'b0;
  wire scrub_addr = 1'b0;

  // ---- Memories ----------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // Scrub, correction and activity outputs stay open until the scrub unit is connected
  wire [MEMS-1:0] scrub_ready;
  wire [MEMS-1:0] scrub_rsp_valid;
  wire [MEMS-1:0] scrub_rsp_addr;
  wire [MEMS-1:0] scrub_rsp_corrected;
  wire [MEMS-1:0] scrub_rsp_uncorrectable;
  wire [MEMS-1:0] scrub_waiting;
  wire [MEMS-1:0] scrub_urgent;
  wire [MEMS-1:0] a_cs_active;
  wire [MEMS-1:0] b_cs_active;
  wire [MEMS-1:0] mem_corrected;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_ecc_ram_2p #(
      .DATA_W  (SHAPE_W),
      .DEPTH   (2),
      .ADDR_W  (1),
      .SCRUB_EN(0)
  ) u_shape_ram (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (mem_init[0]),
      .a_rd_en                (rd_en),
      .a_rd_addr              (rd_bank),
      .a_rsp_valid            (mem_rsp_valid[0]),
      .a_rsp_data             (shape_data),
      .a_rsp_corrected        (mem_corrected[0]),
      .a_rsp_uncorrectable    (mem_rsp_ue[0]),
      .s_wr_valid             (wr_hit[0]),
      .s_wr_ready             (wr_ready[0]),
      .s_wr_addr              (wr_bank),
      .s_wr_data              (shape_wdata),
      .s_scrub_valid          (scrub_valid),
      .s_scrub_ready          (scrub_ready[0]),
      .s_scrub_addr           (scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid[0]),
      .scrub_rsp_addr         (scrub_rsp_addr[0]),
      .scrub_rsp_corrected    (scrub_rsp_corrected[0]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[0]),
      .scrub_waiting          (scrub_waiting[0]),
      .scrub_urgent           (scrub_urgent[0]),
      .a_cs_active            (a_cs_active[0]),
      .b_cs_active            (b_cs_active[0])
  );

  brn_ecc_ram_2p #(
      .DATA_W  (PZ_W),
      .DEPTH   (2),
      .ADDR_W  (1),
      .SCRUB_EN(0)
  ) u_pz_ram (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (mem_init[1]),
      .a_rd_en                (rd_en),
      .a_rd_addr              (rd_bank),
      .a_rsp_valid            (mem_rsp_valid[1]),
      .a_rsp_data             (pz_data),
      .a_rsp_corrected        (mem_corrected[1]),
      .a_rsp_uncorrectable    (mem_rsp_ue[1]),
      .s_wr_valid             (wr_hit[1]),
      .s_wr_ready             (wr_ready[1]),
      .s_wr_addr              (wr_bank),
      .s_wr_data              (pz_wdata),
      .s_scrub_valid          (scrub_valid),
      .s_scrub_ready          (scrub_ready[1]),
      .s_scrub_addr           (scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid[1]),
      .scrub_rsp_addr         (scrub_rsp_addr[1]),
      .scrub_rsp_corrected    (scrub_rsp_corrected[1]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[1]),
      .scrub_waiting          (scrub_waiting[1]),
      .scrub_urgent           (scrub_urgent[1]),
      .a_cs_active            (a_cs_active[1]),
      .b_cs_active            (b_cs_active[1])
  );

  brn_ecc_ram_2p #(
      .DATA_W  (NORM_W),
      .DEPTH   (2),
      .ADDR_W  (1),
      .SCRUB_EN(0)
  ) u_norm_ram (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (mem_init[2]),
      .a_rd_en                (rd_en),
      .a_rd_addr              (rd_bank),
      .a_rsp_valid            (mem_rsp_valid[2]),
      .a_rsp_data             (norm_data),
      .a_rsp_corrected        (mem_corrected[2]),
      .a_rsp_uncorrectable    (mem_rsp_ue[2]),
      .s_wr_valid             (wr_hit[2]),
      .s_wr_ready             (wr_ready[2]),
      .s_wr_addr              (wr_bank),
      .s_wr_data              (norm_wdata),
      .s_scrub_valid          (scrub_valid),
      .s_scrub_ready          (scrub_ready[2]),
      .s_scrub_addr           (scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid[2]),
      .scrub_rsp_addr         (scrub_rsp_addr[2]),
      .scrub_rsp_corrected    (scrub_rsp_corrected[2]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[2]),
      .scrub_waiting          (scrub_waiting[2]),
      .scrub_urgent           (scrub_urgent[2]),
      .a_cs_active            (a_cs_active[2]),
      .b_cs_active            (b_cs_active[2])
  );

  assign init_done      = &mem_init;
  assign rsp_valid      = &mem_rsp_valid;
  assign rsp_rise       = shape_data[6:0];
  assign rsp_flat       = shape_data[12:7];
  assign rsp_pileup_pre = shape_data[20:13];
  assign rsp_pz         = pz_data;
  assign rsp_gain       = norm_data[15:0];
  assign rsp_shift      = norm_data[21:16];
  assign rsp_ue         = |mem_rsp_ue;

  // ---- Uncorrectable word reporting -------------------------------------------

  // A bad word is read with every sample until rewritten, so each word is reported once.
  // The clear after a rewrite waits two ticks, so a read issued beside the write, which
  // still returns the old word, does not report it again.
  reg             rd_bank_s1_reg;
  reg             rd_bank_s2_reg;
  reg  [     1:0] reported_reg                [0:MEMS-1];
  reg  [     1:0] reported_next               [0:MEMS-1];
  reg             ue_report_reg;
  reg             ue_report_next;
  reg  [MEMS-1:0] wr_fire_s1_reg;
  reg  [MEMS-1:0] wr_fire_s2_reg;
  reg             wr_bank_s1_reg;
  reg             wr_bank_s2_reg;
  wire [MEMS-1:0] wr_fire = wr_hit & wr_ready;

  always @(posedge clk) begin
    rd_bank_s1_reg <= rd_bank;
    rd_bank_s2_reg <= rd_bank_s1_reg;
    wr_bank_s1_reg <= wr_bank;
    wr_bank_s2_reg <= wr_bank_s1_reg;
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
      if (mem_rsp_ue[mem] && !reported_reg[mem][rd_bank_s2_reg]) begin
        ue_report_next = 1'b1;
        reported_next[mem][rd_bank_s2_reg] = 1'b1;
      end
      if (wr_fire_s2_reg[mem]) reported_next[mem][wr_bank_s2_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ue_report_reg <= 1'b0;
      for (mem = 0; mem < MEMS; mem = mem + 1) reported_reg[mem] <= 2'b00;
    end else begin
      ue_report_reg <= ue_report_next;
      for (mem = 0; mem < MEMS; mem = mem + 1) reported_reg[mem] <= reported_next[mem];
    end
  end

  assign ue_report = ue_report_reg;

endmodule
