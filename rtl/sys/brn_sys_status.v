// ============================================================================
// brn_sys_status.v : interrupt status and dropped-entry count
// ============================================================================

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_status #(
    parameter INDEX_W = 10
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               wr_ok,
    input  wire [INDEX_W-1:0] wr_index,
    input  wire [        7:0] wr_data,
    input  wire [        7:0] irq_set,
    input  wire [        3:0] drop_count,
    output wire [        7:0] irq_status,
    output wire [       31:0] log_dropped
);

  // ---- Register words --------------------------------------------------------

  localparam ADDR_W = INDEX_W + 2;

  localparam [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam [ADDR_W-1:0] ADDR_LOG_DROPPED = 12'h070;

  localparam DROPPED_W = 32;
  localparam [DROPPED_W-1:0] DROPPED_MAX = {DROPPED_W{1'b1}};

  wire irq_status_we = wr_ok && wr_index == ADDR_IRQ_STATUS[ADDR_W-1:2];
  wire log_dropped_we = wr_ok && wr_index == ADDR_LOG_DROPPED[ADDR_W-1:2];

  // ---- Interrupts -------------------------------------------------------------------------

  // A hardware set in the tick of a clearing write keeps the bit set.
  wire [7:0] irq_status_q;
  wire [7:0] irq_clear = irq_status_we ? wr_data[7:0] : 8'h00;

  brn_tmr_reg #(
      .WIDTH      (8),
      .RESET_VALUE(0)
  ) u_irq_status (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ((irq_status_q & ~irq_clear) | irq_set),
      .q       (irq_status_q),
      .mismatch()
  );

  assign irq_status = irq_status_q;

  // ---- Dropped log entries ---------------------------------------------------------------

  // At most 12 entries are added in a tick. The low nibble adds them and the
  // upper bits take an increment formed ahead on its carry, which keeps the
  // long carry chain off the path from the drop pulses.
  localparam DROP_LOW_W = 4;
  localparam DROP_HIGH_W = DROPPED_W - DROP_LOW_W;

  wire [DROPPED_W-1:0] dropped_q;
  wire [DROP_LOW_W:0] dropped_low = {1'b0, dropped_q[DROP_LOW_W-1:0]} + {1'b0, drop_count};
  wire [DROP_HIGH_W-1:0] dropped_high = dropped_q[DROPPED_W-1:DROP_LOW_W];
  wire [DROP_HIGH_W-1:0] dropped_high_plus = dropped_high + 1'b1;
  wire dropped_full = (&dropped_high) && dropped_low[DROP_LOW_W];
  wire [  DROPPED_W-1:0] dropped_sum = dropped_full ? DROPPED_MAX : {
    dropped_low[DROP_LOW_W] ? dropped_high_plus : dropped_high, dropped_low[DROP_LOW_W-1:0]
  };
  wire [DROPPED_W-1:0] dropped_next = log_dropped_we ? {{DROP_HIGH_W{1'b0}}, drop_count} : dropped_sum;

  brn_tmr_reg #(
      .WIDTH      (DROPPED_W),
      .RESET_VALUE(0)
  ) u_log_dropped (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (dropped_next),
      .q       (dropped_q),
      .mismatch()
  );

  assign log_dropped = dropped_q;

endmodule
