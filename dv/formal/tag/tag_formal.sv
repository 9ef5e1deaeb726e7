// ============================================================================
// tag_formal.sv : proof harness, ingress tags carry the tick of the sample
// ============================================================================

`include "brn_defs.vh"

module tag_formal (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [`BRN_NUM_LANES*`BRN_SAMPLE_W-1:0] adc_data,
    input logic                                     adc_frame,
    input logic                                     cur_parity,
    input logic                                     cur_bank,
    input logic                                     processing_en,
    input logic [           `BRN_NUM_CHANNELS-1:0] chan_active,
    input logic                                     cfg_wr_valid,
    input logic                                     cfg_wr_bank,
    input logic [            `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input logic [             `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input logic [             `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    input logic                                     m_log_ready,
    input logic                                     scrub_valid,
    input logic [           `BRN_SCRUB_ADDR_W-1:0] scrub_addr
);

  localparam int LATENCY = 4;
  localparam int TICK_W = `BRN_TICK_W;
  localparam int TAG_W = `BRN_TAG_W;

  // ---- Time ------------------------------------------------------------------

  // The local time counts up by one every tick from any start value
  logic [TICK_W-1:0] local_tick;

  always_ff @(posedge clk) local_tick <= local_tick + 1'b1;

  // ---- Unit ------------------------------------------------------------------

  logic                      smp_valid;
  logic [TAG_W-1:0]          smp_tag;
  logic [`BRN_NUM_LANES-1:0] trig_valid;
  logic [TAG_W-1:0]          trig_tag;

  brn_ingress u_ingress (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .adc_data               (adc_data),
      .adc_frame              (adc_frame),
      .local_tick             (local_tick),
      .cur_parity             (cur_parity),
      .cur_bank               (cur_bank),
      .processing_en          (processing_en),
      .chan_active            (chan_active),
      .cfg_wr_valid           (cfg_wr_valid),
      .cfg_wr_ready           (),
      .cfg_wr_bank            (cfg_wr_bank),
      .cfg_wr_table           (cfg_wr_table),
      .cfg_wr_addr            (cfg_wr_addr),
      .cfg_wr_data            (cfg_wr_data),
      .smp_valid              (smp_valid),
      .smp_slot               (),
      .smp_value              (),
      .smp_trigger            (),
      .smp_tag                (smp_tag),
      .trig_valid             (trig_valid),
      .trig_slot              (),
      .trig_tag               (trig_tag),
      .m_log_valid            (),
      .m_log_ready            (m_log_ready),
      .m_log_data             (),
      .log_drop_pulse         (),
      .init_done              (),
      .s_scrub_valid          (scrub_valid),
      .s_scrub_ready          (),
      .s_scrub_addr           (scrub_addr),
      .scrub_rsp_valid        (),
      .scrub_rsp_corrected    (),
      .scrub_rsp_uncorrectable(),
      .fn_corrected           (),
      .fn_uncorrectable       (),
      .param_ue               ()
  );

  // ---- Reset in the first cycle ----------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ---- Tag of each tick ------------------------------------------------------

  // Tag of the tick LATENCY ticks back, and the ticks since reset up to LATENCY
  logic [TAG_W-1:0] history_reg[LATENCY];
  logic [2:0] since_reset_reg;

  always_ff @(posedge clk) begin
    history_reg[0] <= {cur_bank, cur_parity, local_tick};
    for (int stage = 1; stage < LATENCY; stage++) history_reg[stage] <= history_reg[stage-1];
    if (!rst_n) since_reset_reg <= '0;
    else if (since_reset_reg != 3'(LATENCY)) since_reset_reg <= since_reset_reg + 1'b1;
  end

  // A trigger in tick t + 4 carries the bank, parity and time of tick t, and the
  // sample link runs in every tick from the fourth after reset.
  always_comb begin
    if (started && rst_n) begin
      if (|trig_valid) assert (trig_tag == history_reg[LATENCY-1]);
      if (smp_valid) assert (smp_tag == history_reg[LATENCY-1]);
      if (since_reset_reg == 3'(LATENCY)) assert (smp_valid);
    end
  end

  // A sample leaves with a bank and parity that are no longer in force
  always_comb begin
    if (started && rst_n) cover (smp_valid && smp_tag[TAG_W-1-:2] != {cur_bank, cur_parity});
  end

endmodule
