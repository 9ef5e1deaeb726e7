// ============================================================================
// brn_sys_rail_regs.v : triplicated latch-up supervisor registers
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_rail_regs #(
    parameter INDEX_W = 10
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               wr_ok,
    input  wire [INDEX_W-1:0] wr_index,
    input  wire [       27:0] wr_data,
    output wire [       47:0] rail_delta,
    output wire [       47:0] rail_on_step,
    output wire [       63:0] rail_chmask,
    output wire [      191:0] chan_step,
    output wire [       11:0] rail_tol,
    output wire [        6:0] rail_holdoff_ms,
    output wire [       11:0] rail_settle,
    output wire [       11:0] rail_mask_time,
    output wire [        7:0] rail_window,
    output wire [        3:0] rail_base_shift
);

  // ---- Register words --------------------------------------------------------

  localparam ADDR_W = INDEX_W + 2;
  localparam WORD_W = 7;

  localparam [ADDR_W-1:0] ADDR_RAIL_DELTA = 12'h0A0;
  localparam [ADDR_W-1:0] ADDR_RAIL_ON_STEP = 12'h0B0;
  localparam [ADDR_W-1:0] ADDR_RAIL_CHMASK = 12'h0C0;
  localparam [ADDR_W-1:0] ADDR_CHAN_STEP = 12'h0D0;
  localparam [ADDR_W-1:0] ADDR_RAIL_TOL = 12'h0F0;
  localparam [ADDR_W-1:0] ADDR_RAIL_HOLDOFF = 12'h0F4;
  localparam [ADDR_W-1:0] ADDR_RAIL_SETTLE = 12'h0F8;
  localparam [ADDR_W-1:0] ADDR_RAIL_MASK_TIME = 12'h0FC;
  localparam [ADDR_W-1:0] ADDR_RAIL_WINDOW = 12'h100;
  localparam [ADDR_W-1:0] ADDR_RAIL_BASE_SHIFT = 12'h104;
  localparam NUM_WORDS = (ADDR_RAIL_BASE_SHIFT >> 2) + 1;

  localparam [63:0] CHMASK_RESET = 64'hC000_3000_0FC0_003F;

  localparam NUM_RAILS = `BRN_NUM_RAILS;
  localparam NUM_STEP_WORDS = `BRN_NUM_CHANNELS / 2;

  wire [NUM_WORDS-1:0] wr_hit;

  genvar word;
  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_wr_hit
      localparam [INDEX_W-1:0] WORD = word;
      assign wr_hit[word] = wr_ok && wr_index == WORD;
    end
  endgenerate

  // ---- Rail registers ----------------------------------------------------------

  genvar index;
  generate
    for (index = 0; index < NUM_RAILS; index = index + 1) begin : g_rail
      localparam [WORD_W-1:0] DELTA_WORD = ADDR_RAIL_DELTA[WORD_W+1:2] + index;
      localparam [WORD_W-1:0] ON_STEP_WORD = ADDR_RAIL_ON_STEP[WORD_W+1:2] + index;
      localparam [WORD_W-1:0] CHMASK_WORD = ADDR_RAIL_CHMASK[WORD_W+1:2] + index;

      brn_tmr_reg #(
          .WIDTH      (12),
          .RESET_VALUE(200)
      ) u_delta (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (wr_hit[DELTA_WORD]),
          .wdata   (wr_data[11:0]),
          .q       (rail_delta[12*index+:12]),
          .mismatch()
      );

      brn_tmr_reg #(
          .WIDTH      (12),
          .RESET_VALUE(0)
      ) u_on_step (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (wr_hit[ON_STEP_WORD]),
          .wdata   (wr_data[11:0]),
          .q       (rail_on_step[12*index+:12]),
          .mismatch()
      );

      brn_tmr_reg #(
          .WIDTH      (16),
          .RESET_VALUE(CHMASK_RESET[16*index+:16])
      ) u_chmask (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (wr_hit[CHMASK_WORD]),
          .wdata   (wr_data[15:0]),
          .q       (rail_chmask[16*index+:16]),
          .mismatch()
      );
    end

    for (index = 0; index < NUM_STEP_WORDS; index = index + 1) begin : g_chan_step
      localparam [WORD_W-1:0] STEP_WORD = ADDR_CHAN_STEP[WORD_W+1:2] + index;

      brn_tmr_reg #(
          .WIDTH      (24),
          .RESET_VALUE(0)
      ) u_step (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (wr_hit[STEP_WORD]),
          .wdata   ({wr_data[27:16], wr_data[11:0]}),
          .q       (chan_step[24*index+:24]),
          .mismatch()
      );
    end
  endgenerate

  brn_tmr_reg #(
      .WIDTH      (12),
      .RESET_VALUE(32)
  ) u_rail_tol (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_RAIL_TOL[WORD_W+1:2]]),
      .wdata   (wr_data[11:0]),
      .q       (rail_tol),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (7),
      .RESET_VALUE(10)
  ) u_rail_holdoff (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_RAIL_HOLDOFF[WORD_W+1:2]]),
      .wdata   (wr_data[6:0]),
      .q       (rail_holdoff_ms),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (12),
      .RESET_VALUE(200)
  ) u_rail_settle (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_RAIL_SETTLE[WORD_W+1:2]]),
      .wdata   (wr_data[11:0]),
      .q       (rail_settle),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (12),
      .RESET_VALUE(500)
  ) u_rail_mask_time (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_RAIL_MASK_TIME[WORD_W+1:2]]),
      .wdata   (wr_data[11:0]),
      .q       (rail_mask_time),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (8),
      .RESET_VALUE(60)
  ) u_rail_window (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_RAIL_WINDOW[WORD_W+1:2]]),
      .wdata   (wr_data[7:0]),
      .q       (rail_window),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (4),
      .RESET_VALUE(4)
  ) u_rail_base_shift (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_RAIL_BASE_SHIFT[WORD_W+1:2]]),
      .wdata   (wr_data[3:0]),
      .q       (rail_base_shift),
      .mismatch()
  );

endmodule
