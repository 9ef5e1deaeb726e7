// ============================================================================
// brn_bnn_tables.v : classifier table and network row assembly
// ============================================================================

`include "brn_defs.vh"

module brn_bnn_tables (
    input  wire                           clk,
    input  wire                           rst_n,
    output wire                           init_done,
    input  wire                           cfg_wr_valid,
    output wire                           cfg_wr_ready,
    input  wire                           cfg_wr_bank,
    input  wire [   `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [    `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [    `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    input  wire                           network_init_done,
    output wire                           m_row_valid,
    input  wire                           m_row_ready,
    output wire [`BRN_NET_ROW_ADDR_W-1:0] m_row_addr,
    output wire [         `BRN_ROW_W-1:0] m_row_weights,
    output wire [                 64-1:0] m_row_thresholds,
    input  wire                           class_rd_en,
    input  wire                           class_rd_bank,
    output wire                           class_rsp_valid,
    output wire [                 16-1:0] class_rsp_margin,
    output wire                           class_rsp_enable,
    output wire                           class_rsp_uncorrectable
);

  // ---- Table fields --------------------------------------------------------

  localparam WORD_W = `BRN_CFG_DATA_W;
  localparam ROW_WORDS = 18;
  localparam WEIGHT_WORDS = 16;
  localparam BUFFER_W = ROW_WORDS * WORD_W;
  localparam [4:0] LAST_WORD = 5'd17;
  localparam CLASS_W = 17;
  localparam MARGIN_W = 16;

  wire [         7:0] cfg_row = cfg_wr_addr[12:5];
  wire [         4:0] cfg_word = cfg_wr_addr[4:0];
  wire                network_table = (cfg_wr_table == `BRN_TABLE_NETWORK);
  wire                classifier_table = (cfg_wr_table == `BRN_TABLE_CLASSIFIER);

  // ---- Network row buffer --------------------------------------------------

  reg  [BUFFER_W-1:0] row_buffer_reg;
  reg                 row_pending_reg;
  reg  [         8:0] row_addr_reg;
  wire                classifier_init_done;

  // The buffer is the write data, so no word is taken while a row waits for its port cycle
  wire                network_ready = network_init_done && !row_pending_reg;
  wire                classifier_ready = classifier_init_done;

  assign cfg_wr_ready = cfg_wr_valid &&
      ((network_table && network_ready) || (classifier_table && classifier_ready));

  wire network_fire = cfg_wr_valid && network_table && network_ready;
  wire classifier_fire = cfg_wr_valid && classifier_table && classifier_ready;
  wire row_close = network_fire && (cfg_word == LAST_WORD);

  genvar word;
  generate
    for (word = 0; word < ROW_WORDS; word = word + 1) begin : g_buffer
      always @(posedge clk) begin
        if (network_fire && cfg_word == word) row_buffer_reg[word*WORD_W+:WORD_W] <= cfg_wr_data;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) row_pending_reg <= 1'b0;
    else if (row_close) row_pending_reg <= 1'b1;
    else if (row_pending_reg && m_row_ready) row_pending_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (row_close) row_addr_reg <= {cfg_wr_bank, cfg_row};
  end

  assign m_row_valid      = row_pending_reg;
  assign m_row_addr       = row_addr_reg;
  assign m_row_weights    = row_buffer_reg[WEIGHT_WORDS*WORD_W-1:0];
  assign m_row_thresholds = row_buffer_reg[BUFFER_W-1:WEIGHT_WORDS*WORD_W];

  // ---- CLASSIFIER table ----------------------------------------------------

  // Only word 0 carries fields, so words 1 to 3 are accepted and dropped
  wire               classifier_write = classifier_fire && (cfg_wr_addr == {`BRN_CFG_ADDR_W{1'b0}});
  wire [CLASS_W-1:0] classifier_data;

  /* verilator lint_off PINCONNECTEMPTY */
  brn_ecc_ram_2p #(
      .DATA_W  (CLASS_W),
      .DEPTH   (2),
      .ADDR_W  (1),
      .SCRUB_EN(1)
  ) u_classifier (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (classifier_init_done),
      .a_rd_en                (class_rd_en),
      .a_rd_addr              (class_rd_bank),
      .a_rsp_valid            (class_rsp_valid),
      .a_rsp_data             (classifier_data),
      .a_rsp_corrected        (),
      .a_rsp_uncorrectable    (class_rsp_uncorrectable),
      .s_wr_valid             (classifier_write),
      .s_wr_ready             (),
      .s_wr_addr              (cfg_wr_bank),
      .s_wr_data              (cfg_wr_data[CLASS_W-1:0]),
      .s_scrub_valid          (1'b0),
      .s_scrub_ready          (),
      .s_scrub_addr           (1'b0),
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

  assign class_rsp_margin = classifier_data[MARGIN_W-1:0];
  assign class_rsp_enable = classifier_data[MARGIN_W];
  assign init_done        = classifier_init_done;

endmodule
