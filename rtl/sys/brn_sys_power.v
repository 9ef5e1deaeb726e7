// ============================================================================
// brn_sys_power.v : activity counters of the unit clock gates and memory selects
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_power (
    input  wire                                            clk,
    input  wire                                            rst_n,
    input  wire [                      `BRN_NUM_GATES-1:0] gate_request,
    input  wire [                    `BRN_NUM_SELECTS-1:0] sram_select,
    input  wire                                            act_clear,
    output wire [                                    31:0] act_ticks,
    output wire [(`BRN_NUM_GATES+`BRN_NUM_SELECTS)*32-1:0] act_counts
);

  localparam NUM_COUNTS = `BRN_NUM_GATES + `BRN_NUM_SELECTS;
  localparam COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // ---- Activity counters ----------------------------------------------------------

  genvar index;

  // Counting stops when ACT_TICKS saturates, so every ratio stays exact. The counters
  // are triplicated, because one flip would otherwise stay in the count until a clear.
  wire [COUNT_W-1:0] ticks;
  wire               counting = ticks != COUNT_MAX;
  wire [COUNT_W-1:0] ticks_next = act_clear ? {COUNT_W{1'b0}} : counting ? ticks + 1'b1 : ticks;

  brn_tmr_reg #(
      .WIDTH      (COUNT_W),
      .RESET_VALUE({COUNT_W{1'b0}})
  ) u_ticks (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (ticks_next),
      .q       (ticks),
      .mismatch()
  );

  assign act_ticks = ticks;

  // The anomaly gate and select count last, so the first eight counters keep their
  // places in the register map and the housekeeping words.
  wire [NUM_COUNTS-1:0] active = {
    sram_select[`BRN_SELECT_ANOMALY],
    gate_request[`BRN_GATE_ANOM],
    sram_select[`BRN_SELECT_COUNTERS:0],
    gate_request[`BRN_GATE_CFG:0]
  };

  generate
    for (index = 0; index < NUM_COUNTS; index = index + 1) begin : g_count
      wire [COUNT_W-1:0] count;
      wire [COUNT_W-1:0] count_next = act_clear ? {COUNT_W{1'b0}} :
          (counting && active[index]) ? count + 1'b1 : count;

      brn_tmr_reg #(
          .WIDTH      (COUNT_W),
          .RESET_VALUE({COUNT_W{1'b0}})
      ) u_count (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (1'b1),
          .wdata   (count_next),
          .q       (count),
          .mismatch()
      );

      assign act_counts[index*COUNT_W+:COUNT_W] = count;
    end
  endgenerate

endmodule
