// ============================================================================
// brn_sys_status.v : interrupt status, telemetry totals, housekeeping schedule
// ============================================================================

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_status #(
    parameter INDEX_W = 10,
    parameter IRQ_W   = 10
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               wr_ok,
    input  wire [INDEX_W-1:0] wr_index,
    input  wire [  IRQ_W-1:0] wr_data,
    input  wire [  IRQ_W-1:0] irq_set,
    input  wire [        3:0] drop_count,
    input  wire               raw_cnt_valid,
    input  wire               raw_cnt_sent,
    input  wire               hk_skip_pulse,
    input  wire               second_tick,
    input  wire [        7:0] hk_period,
    output wire [  IRQ_W-1:0] irq_status,
    output wire [       31:0] log_dropped,
    output wire [       31:0] raw_sent_total,
    output wire [       31:0] raw_dropped_total,
    output wire [       31:0] hk_skipped,
    output wire               hk_due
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
  wire [IRQ_W-1:0] irq_status_q;
  wire [IRQ_W-1:0] irq_clear = irq_status_we ? wr_data : {IRQ_W{1'b0}};

  brn_tmr_reg #(
      .WIDTH      (IRQ_W),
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

  // ---- Telemetry totals -------------------------------------------------------------------

  wire [31:0] raw_sent_q;
  wire [31:0] raw_dropped_q;
  wire [31:0] hk_skipped_q;

  wire        raw_sent_add = raw_cnt_valid && raw_cnt_sent && raw_sent_q != DROPPED_MAX;
  wire        raw_dropped_add = raw_cnt_valid && !raw_cnt_sent && raw_dropped_q != DROPPED_MAX;
  wire        hk_skipped_add = hk_skip_pulse && hk_skipped_q != DROPPED_MAX;

  brn_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(0)
  ) u_raw_sent (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (raw_sent_add),
      .wdata   (raw_sent_q + 32'd1),
      .q       (raw_sent_q),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(0)
  ) u_raw_dropped (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (raw_dropped_add),
      .wdata   (raw_dropped_q + 32'd1),
      .q       (raw_dropped_q),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(0)
  ) u_hk_skipped (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (hk_skipped_add),
      .wdata   (hk_skipped_q + 32'd1),
      .q       (hk_skipped_q),
      .mismatch()
  );

  assign raw_sent_total    = raw_sent_q;
  assign raw_dropped_total = raw_dropped_q;
  assign hk_skipped        = hk_skipped_q;

  // ---- Housekeeping schedule --------------------------------------------------------------

  wire [7:0] hk_seconds_q;
  wire [8:0] hk_seconds_plus = {1'b0, hk_seconds_q} + 9'd1;
  wire       hk_period_on = hk_period != 8'd0;
  wire       hk_due_now = second_tick && hk_period_on && hk_seconds_plus >= {1'b0, hk_period};
  reg  [7:0] hk_seconds_next;

  always @* begin
    hk_seconds_next = hk_seconds_q;
    if (!hk_period_on || hk_due_now) hk_seconds_next = 8'd0;
    else if (second_tick) hk_seconds_next = hk_seconds_plus[7:0];
  end

  brn_tmr_reg #(
      .WIDTH      (9),
      .RESET_VALUE(0)
  ) u_hk_schedule (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({hk_due_now, hk_seconds_next}),
      .q       ({hk_due, hk_seconds_q}),
      .mismatch()
  );

endmodule
