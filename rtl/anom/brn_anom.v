// ============================================================================
// brn_anom.v : binarized autoencoder anomaly unit
// ============================================================================

`include "brn_defs.vh"

module brn_anom (
    input  wire                          clk_free,
    input  wire                          rst_n,
    input  wire                          gate_request,
    output wire                          init_done,
    output wire                          busy,
    input  wire                          s_start_valid,
    output wire                          s_start_ready,
    input  wire [ `BRN_ANOM_START_W-1:0] s_start_data,
    output wire                          m_result_valid,
    input  wire                          m_result_ready,
    output wire [`BRN_ANOM_RESULT_W-1:0] m_result_data,
    input  wire                          cancel_valid,
    input  wire [  `BRN_ANOM_PASS_W-1:0] cancel_pass,
    output wire                          ue_valid,
    output wire                          ue_from_pass,
    output wire                          ue_bank,
    output wire [                 6-1:0] ue_row,
    output wire                          recover_pulse,
    input  wire                          cfg_wr_valid,
    output wire                          cfg_wr_ready,
    input  wire                          cfg_wr_bank,
    input  wire [  `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [   `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [   `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    input  wire                          s_scrub_valid,
    output wire                          s_scrub_ready,
    // Only a[6:0] is decoded, because the scrub asks for no word past 127
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                          scrub_rsp_valid,
    output wire                          scrub_rsp_corrected,
    output wire                          scrub_rsp_uncorrectable,
    output wire [  `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [  `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire                          sram_select
);

  // ---- Clock gate --------------------------------------------------------------------

  // Held inside the unit, so its clock tree starts at the clk_free pin
  wire clk;

  brn_clock_gate u_gate (
      .clk     (clk_free),
      .enable  (gate_request),
      .force_on(!rst_n),
      .gclk    (clk)
  );

  // ---- Sizes -----------------------------------------------------------------------

  localparam FEATURE_W = `BRN_FEATURE_W;
  localparam ADDR_W = `BRN_ANOM_ROW_ADDR_W;
  localparam PASS_W = `BRN_ANOM_PASS_W;
  localparam THRESH_W = `BRN_ANOM_THRESH_W;
  localparam RESULT_W = `BRN_ANOM_RESULT_W;
  localparam COUNT_W = `BRN_ERR_COUNT_W;

  // ---- Cancel --------------------------------------------------------------------------

  reg              cancel_reg;
  reg [PASS_W-1:0] cancel_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) cancel_reg <= 1'b0;
    else cancel_reg <= cancel_valid;
  end

  always @(posedge clk) begin
    if (cancel_valid) cancel_pass_reg <= cancel_pass;
  end

  // ---- Table rows ----------------------------------------------------------------------

  wire                 mem_init_done;
  wire                 row_valid;
  wire                 row_ready;
  wire [   ADDR_W-1:0] row_addr;
  wire [FEATURE_W-1:0] row_weights;
  wire [       64-1:0] row_thresholds;

  brn_anom_rows u_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .mem_init_done   (mem_init_done),
      .cfg_wr_valid    (cfg_wr_valid),
      .cfg_wr_ready    (cfg_wr_ready),
      .cfg_wr_bank     (cfg_wr_bank),
      .cfg_wr_table    (cfg_wr_table),
      .cfg_wr_addr     (cfg_wr_addr),
      .cfg_wr_data     (cfg_wr_data),
      .m_row_valid     (row_valid),
      .m_row_ready     (row_ready),
      .m_row_addr      (row_addr),
      .m_row_weights   (row_weights),
      .m_row_thresholds(row_thresholds)
  );

  // ---- Anomaly memory ------------------------------------------------------------------

  wire                 read_valid;
  wire                 read_ready;
  wire [   ADDR_W-1:0] read_addr;
  wire [FEATURE_W-1:0] mem_weights;
  wire [       64-1:0] mem_thresholds;
  wire                 mem_corrected;
  wire                 mem_uncorrectable;
  wire [   ADDR_W-1:0] mem_scrub_rsp_addr;
  wire                 mem_scrub_uncorrectable;
  wire                 mem_select;

  /* verilator lint_off PINCONNECTEMPTY */
  brn_row_mem #(
      .SCRUB_EN(1),
      .GROUPS  (1),
      .DEPTH   (128),
      .ADDR_W  (ADDR_W),
      .WORD_W  (`BRN_ANOM_WORD_W)
  ) u_anommem (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (mem_init_done),
      .s_read_valid           (read_valid),
      .s_read_ready           (read_ready),
      .s_read_addr            (read_addr),
      .rsp_valid              (),
      .rsp_weights            (mem_weights),
      .rsp_thresholds         (mem_thresholds),
      .rsp_corrected          (mem_corrected),
      .rsp_uncorrectable      (mem_uncorrectable),
      .s_write_valid          (row_valid),
      .s_write_ready          (row_ready),
      .s_write_addr           (row_addr),
      .s_write_weights        (row_weights),
      .s_write_thresholds     (row_thresholds),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (s_scrub_ready),
      .s_scrub_addr           (s_scrub_addr[ADDR_W-1:0]),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_addr         (mem_scrub_rsp_addr),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(mem_scrub_uncorrectable),
      .scrub_waiting          (),
      .cs_active              (mem_select)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign scrub_rsp_uncorrectable = mem_scrub_uncorrectable;
  assign init_done = mem_init_done;

  // ---- Pass sequencer ------------------------------------------------------------------

  wire                 result_room;
  wire                 dp_ue_valid;
  wire [   PASS_W-1:0] dp_ue_pass;
  wire                 issue;
  wire [   PASS_W-1:0] pass;
  wire [FEATURE_W-1:0] features;
  wire [FEATURE_W-1:0] care;
  wire [ THRESH_W-1:0] threshold;
  wire                 decoder_start;
  wire                 seq_illegal;
  wire                 seq_busy;

  brn_anom_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (mem_init_done),
      .result_room  (result_room),
      .s_start_valid(s_start_valid),
      .s_start_ready(s_start_ready),
      .s_start_data (s_start_data),
      .cancel_valid (cancel_reg),
      .cancel_pass  (cancel_pass_reg),
      .ue_valid     (dp_ue_valid),
      .ue_pass      (dp_ue_pass),
      .read_valid   (read_valid),
      .read_ready   (read_ready),
      .read_addr    (read_addr),
      .issue        (issue),
      .pass         (pass),
      .features     (features),
      .care         (care),
      .threshold    (threshold),
      .decoder_start(decoder_start),
      .illegal      (seq_illegal),
      .busy         (seq_busy)
  );

  // ---- Lanes ---------------------------------------------------------------------------

  wire [  ADDR_W-1:0] code_addr;
  wire                result_valid;
  wire [RESULT_W-1:0] result_data;
  wire [         2:0] results_due;
  wire                dp_busy;

  brn_anom_datapath u_datapath (
      .clk              (clk),
      .rst_n            (rst_n),
      .issue            (issue),
      .issue_addr       (read_addr),
      .issue_pass       (pass),
      .rsp_weights      (mem_weights),
      .rsp_thresholds   (mem_thresholds),
      .rsp_uncorrectable(mem_uncorrectable),
      .features         (features),
      .care             (care),
      .threshold        (threshold),
      .decoder_start    (decoder_start),
      .cancel_valid     (cancel_reg),
      .cancel_pass      (cancel_pass_reg),
      .recover          (seq_illegal),
      .recover_pass     (pass),
      .code_addr        (code_addr),
      .ue_valid         (dp_ue_valid),
      .ue_pass          (dp_ue_pass),
      .result_valid     (result_valid),
      .result_data      (result_data),
      .results_due      (results_due),
      .busy             (dp_busy)
  );

  // ---- Results -------------------------------------------------------------------------

  wire [1:0] held_count;

  brn_anom_results u_results (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (result_valid),
      .push_data     (result_data),
      .cancel_valid  (cancel_reg),
      .cancel_pass   (cancel_pass_reg),
      .m_result_valid(m_result_valid),
      .m_result_ready(m_result_ready),
      .m_result_data (m_result_data),
      .held_count    (held_count)
  );

  assign result_room = ({1'b0, held_count} + results_due) < 3'd2;

  // ---- Reports ---------------------------------------------------------------------------

  // A pass read and a scrub read never decode in the same tick, because they share the port
  reg              ue_valid_reg;
  reg              ue_from_pass_reg;
  reg [ADDR_W-1:0] ue_addr_reg;
  reg              recover_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ue_valid_reg <= 1'b0;
      recover_reg  <= 1'b0;
    end else begin
      ue_valid_reg <= mem_uncorrectable || mem_scrub_uncorrectable;
      recover_reg  <= seq_illegal;
    end
  end

  always @(posedge clk) begin
    if (mem_uncorrectable || mem_scrub_uncorrectable) begin
      ue_from_pass_reg <= mem_uncorrectable;
      ue_addr_reg      <= mem_uncorrectable ? code_addr : mem_scrub_rsp_addr;
    end
  end

  assign ue_valid      = ue_valid_reg;
  assign ue_from_pass  = ue_from_pass_reg;
  assign ue_bank       = ue_addr_reg[ADDR_W-1];
  assign ue_row        = ue_addr_reg[ADDR_W-2:0];
  assign recover_pulse = recover_reg;

  // The memory flags a corrected row once per upset
  brn_err_report #(
      .WIDTH(COUNT_W)
  ) u_err_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .we                (1'b1),
      .corrected_next    ({{(COUNT_W - 1) {1'b0}}, mem_corrected}),
      .uncorrectable_next({{(COUNT_W - 1) {1'b0}}, mem_uncorrectable}),
      .corrected         (fn_corrected),
      .uncorrectable     (fn_uncorrectable)
  );

  // ---- Activity --------------------------------------------------------------------------

  // A scrub access keeps the clock for its response and a write-back behind it
  reg [2:0] scrub_due_reg;
  reg       select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_due_reg <= 3'b000;
      select_reg    <= 1'b0;
    end else begin
      scrub_due_reg <= {scrub_due_reg[1:0], s_scrub_valid && s_scrub_ready};
      select_reg    <= mem_select;
    end
  end

  assign sram_select = select_reg;

  assign busy = !mem_init_done || seq_busy || dp_busy || (held_count != 2'd0) || cancel_reg ||
      ue_valid_reg || recover_reg || row_valid || (|scrub_due_reg) || select_reg;

endmodule
