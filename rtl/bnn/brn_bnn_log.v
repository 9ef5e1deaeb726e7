// ============================================================================
// brn_bnn_log.v : classifier event log source and error pulse
// ============================================================================

`include "brn_defs.vh"

module brn_bnn_log (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           weight_ue_valid,
    input  wire [`BRN_NET_ROW_ADDR_W-1:0] weight_ue_addr,
    input  wire                           table_ue_valid,
    input  wire [     `BRN_LOG_ARG_W-1:0] table_ue_arg,
    input  wire                           table_ue_config,
    input  wire                           queue_ue_valid,
    input  wire [                  4-1:0] queue_ue_entry,
    input  wire                           recover_valid,
    output wire                           m_log_valid,
    input  wire                           m_log_ready,
    output wire [   `BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                           log_drop_pulse,
    output wire                           weight_ue_pulse,
    output wire                           busy
);

  localparam ADDR_W = `BRN_NET_ROW_ADDR_W;
  localparam [`BRN_LOG_ARG_W-1:0] UNIT_CODE = `BRN_LOG_SRC_BNN;
  localparam DROP_W = 6;

  reg log_valid_reg;
  reg [`BRN_LOG_W_ENTRY-1:0] log_data_reg;
  reg [`BRN_LOG_W_ENTRY-1:0] log_entry;

  wire [2:0] log_sources = {2'b00, weight_ue_valid} + {2'b00, table_ue_valid} +
      {2'b00, queue_ue_valid} + {2'b00, recover_valid};
  wire log_new = (log_sources != 3'd0);
  wire log_room = !log_valid_reg || m_log_ready;

  // Entry priority
  always @* begin
    if (weight_ue_valid)
      log_entry = {`BRN_EV_WEIGHT_UE, {(`BRN_LOG_ARG_W - ADDR_W) {1'b0}}, weight_ue_addr};
    else if (table_ue_valid) log_entry = {`BRN_EV_TABLE_UE, table_ue_arg};
    else if (queue_ue_valid) log_entry = {`BRN_EV_QUEUE_UE, 20'd0, queue_ue_entry};
    else log_entry = {`BRN_EV_FSM_RECOVER, UNIT_CODE};
  end

  // Several entries can be lost in one tick, so the losses wait in a count and leave as
  // one drop pulse a tick, so that every lost entry reaches LOG_DROPPED
  wire [2:0] log_lost = !log_new ? 3'd0 : log_room ? log_sources - 3'd1 : log_sources;
  brn_log_drop #(
      .COUNT_W(DROP_W),
      .LOST_W (3)
  ) u_log_drop (
      .clk           (clk),
      .rst_n         (rst_n),
      .lost          (log_lost),
      .log_drop_pulse(log_drop_pulse)
  );

  always @(posedge clk) begin
    if (!rst_n) log_valid_reg <= 1'b0;
    else if (log_new && log_room) log_valid_reg <= 1'b1;
    else if (m_log_ready) log_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (log_new && log_room) log_data_reg <= log_entry;
  end

  // Queue words are not configuration, so they raise no WEIGHT_UE interrupt
  reg ue_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n) ue_pulse_reg <= 1'b0;
    else ue_pulse_reg <= weight_ue_valid || (table_ue_valid && table_ue_config);
  end

  assign weight_ue_pulse = ue_pulse_reg;
  assign m_log_valid = log_valid_reg;
  assign m_log_data = log_data_reg;
  assign busy = log_valid_reg || log_drop_pulse || ue_pulse_reg;

endmodule
