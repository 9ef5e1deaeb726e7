// ============================================================================
// m023_formal.sv : M023 mutant ingress against the design's hold word
// ============================================================================

`include "brn_defs.vh"

module m023_formal (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [`BRN_NUM_LANES*`BRN_SAMPLE_W-1:0] adc_data,
    input logic                                    adc_frame,
    input logic [                 `BRN_TICK_W-1:0] local_tick,
    input logic                                    cur_parity,
    input logic                                    cur_bank,
    input logic                                    processing_en,
    input logic [           `BRN_NUM_CHANNELS-1:0] chan_active,
    input logic                                    cfg_wr_valid,
    input logic                                    cfg_wr_bank,
    input logic [            `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input logic [             `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input logic [             `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    input logic                                    m_log_ready
);

  localparam int LANES = `BRN_NUM_LANES;

  brn_ingress_mutant u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_data      (adc_data),
      .adc_frame     (adc_frame),
      .local_tick    (local_tick),
      .cur_parity    (cur_parity),
      .cur_bank      (cur_bank),
      .processing_en (processing_en),
      .chan_active   (chan_active),
      .cfg_wr_valid  (cfg_wr_valid),
      .cfg_wr_ready  (),
      .cfg_wr_bank   (cfg_wr_bank),
      .cfg_wr_table  (cfg_wr_table),
      .cfg_wr_addr   (cfg_wr_addr),
      .cfg_wr_data   (cfg_wr_data),
      .smp_valid     (),
      .smp_slot      (),
      .smp_value     (),
      .smp_trigger   (),
      .smp_tag       (),
      .trig_valid    (),
      .trig_slot     (),
      .trig_tag      (),
      .m_log_valid   (),
      .m_log_ready   (m_log_ready),
      .m_log_data    (),
      .log_drop_pulse(),
      .init_done     ()
  );

  // ---- Hold word of the design -----------------------------------------------

  // The hold word as the design registers it. Both start from the same power-up
  // value, because the register has no reset.
  logic [LANES*16-1:0] hold_reg;

  always_ff @(posedge clk) begin
    hold_reg <= u_mutant.table_rsp_valid ? u_mutant.table_hold : {LANES * 16{1'b0}};
  end

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (hold_reg == u_mutant.s3_hold_reg);
    end
  end

  // ---- Equivalence -----------------------------------------------------------

  // Every lane takes in_hold only in the branch guarded by in_param_valid, so the
  // two hold words may differ only while the parameters are not valid.
  always_comb begin
    if (started && hold_reg != u_mutant.s3_hold_reg) assert (!u_mutant.s3_param_valid_reg);
  end

endmodule
