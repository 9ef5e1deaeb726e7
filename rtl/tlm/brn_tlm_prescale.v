// ============================================================================
// brn_tlm_prescale.v : two-bank class prescale table
// ============================================================================

`include "brn_defs.vh"

module brn_tlm_prescale (
    input  wire                        clk,
    input  wire                        rst_n,
    output wire                        init_done,
    input  wire                        cfg_wr_valid,
    input  wire                        cfg_wr_bank,
    input  wire [`BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [ `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [ `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    output wire                        cfg_wr_ready
);

  localparam DATA_W = `BRN_CFG_DATA_W;
  localparam WORD_W = 5;
  localparam ADDR_W = WORD_W + 1;
  localparam DEPTH = 1 << ADDR_W;
  localparam [`BRN_CFG_ADDR_W-1:0] WORDS = 17;

  // ---- Configuration writes --------------------------------------------------

  // Addresses past the table are taken and ignored, so a bad image cannot
  // stall the configuration bus.
  wire table_hit = cfg_wr_valid && (cfg_wr_table == `BRN_TABLE_PRESCALE);
  wire in_range = (cfg_wr_addr < WORDS);
  wire ram_ready;

  assign cfg_wr_ready = table_hit && ram_ready;

  // ---- Table memory ----------------------------------------------------------

  // Read by the raw-event sampler; until then only written, and the scrub
  // port is tied off like that of every table.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              rsp_valid;
  wire [DATA_W-1:0] rsp_data;
  wire              rsp_corrected;
  wire              rsp_uncorrectable;
  wire              scrub_ready;
  wire              scrub_rsp_valid;
  wire [ADDR_W-1:0] scrub_rsp_addr;
  wire              scrub_rsp_corrected;
  wire              scrub_rsp_uncorrectable;
  wire              scrub_waiting;
  wire              scrub_urgent;
  wire              cs_active;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_ecc_ram_1p #(
      .DATA_W  (DATA_W),
      .DEPTH   (DEPTH),
      .ADDR_W  (ADDR_W),
      .SCRUB_EN(0)
  ) u_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .s_req_valid            (table_hit && in_range),
      .s_req_ready            (ram_ready),
      .s_req_we               (1'b1),
      .s_req_addr             ({cfg_wr_bank, cfg_wr_addr[WORD_W-1:0]}),
      .s_req_wdata            (cfg_wr_data),
      .rsp_valid              (rsp_valid),
      .rsp_data               (rsp_data),
      .rsp_corrected          (rsp_corrected),
      .rsp_uncorrectable      (rsp_uncorrectable),
      .s_scrub_valid          (1'b0),
      .s_scrub_ready          (scrub_ready),
      .s_scrub_addr           ({ADDR_W{1'b0}}),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_addr         (scrub_rsp_addr),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .scrub_waiting          (scrub_waiting),
      .scrub_urgent           (scrub_urgent),
      .cs_active              (cs_active)
  );

endmodule
