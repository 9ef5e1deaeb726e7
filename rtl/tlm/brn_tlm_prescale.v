// ============================================================================
// brn_tlm_prescale.v : two-bank class prescale table
// ============================================================================

`include "brn_defs.vh"

module brn_tlm_prescale (
    input  wire                         clk,
    input  wire                         rst_n,
    output wire                         init_done,
    input  wire                         cfg_wr_valid,
    input  wire                         cfg_wr_bank,
    input  wire [ `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [  `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [  `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    output wire                         cfg_wr_ready,
    input  wire                         rd_valid,
    input  wire [                  5:0] rd_addr,
    output wire                         rsp_valid,
    output wire [  `BRN_CFG_DATA_W-1:0] rsp_data,
    output wire                         rsp_uncorrectable,
    input  wire                         s_scrub_valid,
    output wire                         s_scrub_ready,
    input  wire [`BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                         scrub_rsp_valid,
    output wire                         scrub_rsp_corrected,
    output wire                         scrub_rsp_uncorrectable,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire [                  1:0] param_ue,
    output wire                         scrub_busy
);

  localparam DATA_W = `BRN_CFG_DATA_W;
  localparam WORD_W = 5;
  localparam ADDR_W = WORD_W + 1;
  localparam DEPTH = 1 << ADDR_W;
  localparam [`BRN_CFG_ADDR_W-1:0] WORDS = 17;

  // ---- Requests ----------------------------------------------------------------

  // The sampler read goes first and a configuration write waits one tick.
  // Addresses past the table are taken and ignored, so a bad image cannot
  // stall the configuration bus.
  wire table_hit = cfg_wr_valid && (cfg_wr_table == `BRN_TABLE_PRESCALE);
  wire in_range = (cfg_wr_addr < WORDS);
  wire ram_ready;

  assign cfg_wr_ready = table_hit && ram_ready && !rd_valid;

  wire              write = table_hit && in_range && !rd_valid;
  wire [ADDR_W-1:0] address = rd_valid ? rd_addr : {cfg_wr_bank, cfg_wr_addr[WORD_W-1:0]};

  // ---- Table memory ------------------------------------------------------------

  wire              rsp_corrected;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W-1:0] scrub_rsp_addr;
  wire              scrub_waiting;
  wire              scrub_urgent;
  wire              cs_active;
  wire              unused_scrub_addr = ^s_scrub_addr[`BRN_SCRUB_ADDR_W-1:ADDR_W];
  /* verilator lint_on UNUSEDSIGNAL */

  brn_ecc_ram_1p #(
      .DATA_W  (DATA_W),
      .DEPTH   (DEPTH),
      .ADDR_W  (ADDR_W),
      .SCRUB_EN(1)
  ) u_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .s_req_valid            (rd_valid || write),
      .s_req_ready            (ram_ready),
      .s_req_we               (!rd_valid),
      .s_req_addr             (address),
      .s_req_wdata            (cfg_wr_data),
      .rsp_valid              (rsp_valid),
      .rsp_data               (rsp_data),
      .rsp_corrected          (rsp_corrected),
      .rsp_uncorrectable      (rsp_uncorrectable),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (s_scrub_ready),
      .s_scrub_addr           (s_scrub_addr[ADDR_W-1:0]),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_addr         (scrub_rsp_addr),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .scrub_waiting          (scrub_waiting),
      .scrub_urgent           (scrub_urgent),
      .cs_active              (cs_active)
  );

  // ---- Scrub in flight ---------------------------------------------------------

  // The gated clock must run until a granted scrub read has answered and a
  // corrected word is written back, which waits for a tick without a
  // functional request.
  reg [2:0] scrub_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_hold_reg <= 3'd0;
    end else if ((s_scrub_valid && s_scrub_ready) || (scrub_rsp_valid && scrub_rsp_corrected)) begin
      scrub_hold_reg <= 3'd4;
    end else if (scrub_hold_reg != 3'd0 && !(rd_valid || write)) begin
      scrub_hold_reg <= scrub_hold_reg - 3'd1;
    end
  end

  // ---- Uncorrectable words -----------------------------------------------------

  // Every uncorrectable read raises the bank's flag, and the classifier asks for a
  // region 0 reload unless that bank already waits for one.
  reg       read_bank_s1_reg;
  reg       read_bank_s2_reg;
  reg [1:0] param_ue_reg;
  reg [1:0] param_ue_next;

  always @(posedge clk) begin
    read_bank_s1_reg <= address[ADDR_W-1];
    read_bank_s2_reg <= read_bank_s1_reg;
  end

  always @* begin
    param_ue_next = 2'b00;
    if (rsp_uncorrectable) param_ue_next[read_bank_s2_reg] = 1'b1;
    if (scrub_rsp_uncorrectable) param_ue_next[scrub_rsp_addr[ADDR_W-1]] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) param_ue_reg <= 2'b00;
    else param_ue_reg <= param_ue_next;
  end

  assign param_ue = param_ue_reg;
  assign scrub_busy = (scrub_hold_reg != 3'd0) || (param_ue_reg != 2'b00);

  // ---- Functional read errors --------------------------------------------------

  assign fn_corrected = {{(`BRN_ERR_COUNT_W - 1) {1'b0}}, rsp_valid && rsp_corrected};
  assign fn_uncorrectable = {{(`BRN_ERR_COUNT_W - 1) {1'b0}}, rsp_valid && rsp_uncorrectable};

endmodule
