// ============================================================================
// brn_log_drop.v : saturating count of lost log entries
// ============================================================================

module brn_log_drop #(
    parameter COUNT_W = 6,
    parameter LOST_W  = 3,
    parameter TMR     = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [LOST_W-1:0] lost,
    output wire              log_drop_pulse
);

  // ---- Next count ----------------------------------------------------------

  wire [COUNT_W-1:0] drop_pending;
  wire [  COUNT_W:0] drop_sum = {1'b0, drop_pending} + {{(COUNT_W + 1 - LOST_W) {1'b0}}, lost} -
      {{COUNT_W{1'b0}}, log_drop_pulse};
  wire [COUNT_W-1:0] drop_pending_next = drop_sum[COUNT_W] ? {COUNT_W{1'b1}} :
      drop_sum[COUNT_W-1:0];

  // ---- Count register ------------------------------------------------------

  generate
    if (TMR != 0) begin : g_tmr
      /* verilator lint_off PINCONNECTEMPTY */  // the voter repairs a copy by itself
      brn_tmr_reg #(
          .WIDTH      (COUNT_W),
          .RESET_VALUE({COUNT_W{1'b0}})
      ) u_drop_pending (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (1'b1),
          .wdata   (drop_pending_next),
          .q       (drop_pending),
          .mismatch()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end else begin : g_plain
      reg [COUNT_W-1:0] drop_pending_reg;

      always @(posedge clk) begin
        if (!rst_n) drop_pending_reg <= {COUNT_W{1'b0}};
        else drop_pending_reg <= drop_pending_next;
      end

      assign drop_pending = drop_pending_reg;
    end
  endgenerate

  assign log_drop_pulse = drop_pending != {COUNT_W{1'b0}};

endmodule
