// ============================================================================
// brn_sys_power.v : unit clock gates and activity counters
// ============================================================================

`include "brn_defs.vh"

module brn_sys_power (
    input  wire                                            clk,
    input  wire                                            rst_n,
    input  wire [                      `BRN_NUM_GATES-1:0] gate_request,
    output wire [                      `BRN_NUM_GATES-1:0] gclk,
    input  wire [                    `BRN_NUM_SELECTS-1:0] sram_select,
    input  wire                                            act_clear,
    output wire [                                    31:0] act_ticks,
    output wire [(`BRN_NUM_GATES+`BRN_NUM_SELECTS)*32-1:0] act_counts
);

  localparam NUM_COUNTS = `BRN_NUM_GATES + `BRN_NUM_SELECTS;
  localparam COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // ---- Clock gates --------------------------------------------------------------

  genvar index;
  generate
    for (index = 0; index < `BRN_NUM_GATES; index = index + 1) begin : g_gate
      brn_clock_gate u_gate (
          .clk     (clk),
          .enable  (gate_request[index]),
          .force_on(!rst_n),
          .gclk    (gclk[index])
      );
    end
  endgenerate

  // ---- Activity counters ----------------------------------------------------------

  // Counting stops when ACT_TICKS saturates, so every ratio stays exact.
  reg  [COUNT_W-1:0] ticks_reg;
  wire               counting = ticks_reg != COUNT_MAX;

  always @(posedge clk) begin
    if (!rst_n || act_clear) begin
      ticks_reg <= {COUNT_W{1'b0}};
    end else if (counting) begin
      ticks_reg <= ticks_reg + 1'b1;
    end
  end

  assign act_ticks = ticks_reg;

  wire [NUM_COUNTS-1:0] active = {sram_select, gate_request};

  generate
    for (index = 0; index < NUM_COUNTS; index = index + 1) begin : g_count
      reg [COUNT_W-1:0] count_reg;

      always @(posedge clk) begin
        if (!rst_n || act_clear) begin
          count_reg <= {COUNT_W{1'b0}};
        end else if (counting && active[index]) begin
          count_reg <= count_reg + 1'b1;
        end
      end

      assign act_counts[index*COUNT_W+:COUNT_W] = count_reg;
    end
  endgenerate

endmodule
