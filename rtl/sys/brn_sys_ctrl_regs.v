// ============================================================================
// brn_sys_ctrl_regs.v : triplicated control, telemetry and time-load registers
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_ctrl_regs #(
    parameter INDEX_W = 10
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           wr_ok,
    input  wire [            INDEX_W-1:0] wr_index,
    input  wire [                   31:0] wr_data,
    input  wire                           time_loaded,
    output wire [                    2:0] ctrl,
    output wire [                    9:0] irq_enable,
    output wire [                    3:0] spi_div,
    output wire [                   15:0] flash_timeout,
    output wire [                    5:0] period_len,
    output wire [                   23:0] pps_tol,
    output wire [                   23:0] pps_tol_next,
    output wire [     `BRN_SECONDS_W-1:0] wdog_limit,
    output wire [  `BRN_NUM_CHANNELS-1:0] chan_en,
    output wire [     `BRN_NUM_RAILS-1:0] rail_en,
    output wire [                   15:0] raw_rate,
    output wire [                    7:0] raw_burst,
    output wire [                    7:0] hk_period,
    output wire [`BRN_SCRUB_PERIOD_W-1:0] scrub_period,
    output wire [                   31:0] time_load_lo,
    output wire [                   31:0] time_load_hi,
    output wire [       `BRN_MTIME_W-1:0] time_load_next,
    output wire                           time_arm,
    output wire                           time_arm_next
);

  // ---- Register words --------------------------------------------------------

  localparam ADDR_W = INDEX_W + 2;
  localparam WORD_W = 7;

  localparam [ADDR_W-1:0] ADDR_CTRL = 12'h00C;
  localparam [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam [ADDR_W-1:0] ADDR_SPI_DIV = 12'h01C;
  localparam [ADDR_W-1:0] ADDR_FLASH_TIMEOUT = 12'h020;
  localparam [ADDR_W-1:0] ADDR_PERIOD_LEN = 12'h024;
  localparam [ADDR_W-1:0] ADDR_PPS_TOL = 12'h02C;
  localparam [ADDR_W-1:0] ADDR_TIME_LOAD_LO = 12'h030;
  localparam [ADDR_W-1:0] ADDR_TIME_LOAD_HI = 12'h034;
  localparam [ADDR_W-1:0] ADDR_TIME_CTRL = 12'h038;
  localparam [ADDR_W-1:0] ADDR_WDOG_LIMIT = 12'h04C;
  localparam [ADDR_W-1:0] ADDR_CHAN_EN = 12'h054;
  localparam [ADDR_W-1:0] ADDR_RAIL_EN = 12'h058;
  localparam [ADDR_W-1:0] ADDR_SCRUB_PERIOD = 12'h138;
  localparam [ADDR_W-1:0] ADDR_RAW_RATE = 12'h150;
  localparam [ADDR_W-1:0] ADDR_RAW_BURST = 12'h154;
  localparam [ADDR_W-1:0] ADDR_HK_PERIOD = 12'h158;
  localparam NUM_WORDS = (ADDR_HK_PERIOD >> 2) + 1;

  localparam NUM_RAILS = `BRN_NUM_RAILS;

  wire [NUM_WORDS-1:0] wr_hit;

  genvar word;
  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_wr_hit
      localparam [INDEX_W-1:0] WORD = word;
      assign wr_hit[word] = wr_ok && wr_index == WORD;
    end
  endgenerate

  // ---- Control registers ---------------------------------------------------------------

  brn_tmr_reg #(
      .WIDTH      (3),
      .RESET_VALUE(0)
  ) u_ctrl (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_CTRL[WORD_W+1:2]]),
      .wdata   (wr_data[2:0]),
      .q       (ctrl),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (10),
      .RESET_VALUE(0)
  ) u_irq_enable (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_IRQ_ENABLE[WORD_W+1:2]]),
      .wdata   (wr_data[9:0]),
      .q       (irq_enable),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (4),
      .RESET_VALUE(`BRN_SPI_DIV_RESET)
  ) u_spi_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_SPI_DIV[WORD_W+1:2]]),
      .wdata   (wr_data[3:0]),
      .q       (spi_div),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (16),
      .RESET_VALUE(`BRN_FLASH_TIMEOUT_RESET)
  ) u_flash_timeout (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_FLASH_TIMEOUT[WORD_W+1:2]]),
      .wdata   (wr_data[15:0]),
      .q       (flash_timeout),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (6),
      .RESET_VALUE(10)
  ) u_period_len (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_PERIOD_LEN[WORD_W+1:2]]),
      .wdata   (wr_data[5:0]),
      .q       (period_len),
      .mismatch()
  );

  assign pps_tol_next = wr_hit[ADDR_PPS_TOL[WORD_W+1:2]] ? wr_data[23:0] : pps_tol;

  brn_tmr_reg #(
      .WIDTH      (24),
      .RESET_VALUE(6400)
  ) u_pps_tol (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (pps_tol_next),
      .q       (pps_tol),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (`BRN_SECONDS_W),
      .RESET_VALUE(60)
  ) u_wdog_limit (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_WDOG_LIMIT[WORD_W+1:2]]),
      .wdata   (wr_data[`BRN_SECONDS_W-1:0]),
      .q       (wdog_limit),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (`BRN_NUM_CHANNELS),
      .RESET_VALUE(0)
  ) u_chan_en (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_CHAN_EN[WORD_W+1:2]]),
      .wdata   (wr_data[`BRN_NUM_CHANNELS-1:0]),
      .q       (chan_en),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (NUM_RAILS),
      .RESET_VALUE(0)
  ) u_rail_en (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_RAIL_EN[WORD_W+1:2]]),
      .wdata   (wr_data[NUM_RAILS-1:0]),
      .q       (rail_en),
      .mismatch()
  );

  // ---- Telemetry and scrub registers -----------------------------------------------------

  brn_tmr_reg #(
      .WIDTH      (16),
      .RESET_VALUE(`BRN_RAW_RATE_RESET)
  ) u_raw_rate (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_RAW_RATE[WORD_W+1:2]]),
      .wdata   (wr_data[15:0]),
      .q       (raw_rate),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (8),
      .RESET_VALUE(`BRN_RAW_BURST_RESET)
  ) u_raw_burst (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_RAW_BURST[WORD_W+1:2]]),
      .wdata   (wr_data[7:0]),
      .q       (raw_burst),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (8),
      .RESET_VALUE(0)
  ) u_hk_period (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_HK_PERIOD[WORD_W+1:2]]),
      .wdata   (wr_data[7:0]),
      .q       (hk_period),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (`BRN_SCRUB_PERIOD_W),
      .RESET_VALUE(`BRN_SCRUB_PERIOD_RESET)
  ) u_scrub_period (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_SCRUB_PERIOD[WORD_W+1:2]]),
      .wdata   (wr_data[`BRN_SCRUB_PERIOD_W-1:0]),
      .q       (scrub_period),
      .mismatch()
  );

  // ---- Time load ---------------------------------------------------------------------

  // The next values go to the time unit, because a load takes the values that
  // the registers hold in the edge tick and is decided one tick earlier.
  wire [31:0] time_load_lo_next = wr_hit[ADDR_TIME_LOAD_LO[WORD_W+1:2]] ? wr_data : time_load_lo;
  wire [31:0] time_load_hi_next = wr_hit[ADDR_TIME_LOAD_HI[WORD_W+1:2]] ? wr_data : time_load_hi;

  brn_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(0)
  ) u_time_load_lo (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (time_load_lo_next),
      .q       (time_load_lo),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(0)
  ) u_time_load_hi (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (time_load_hi_next),
      .q       (time_load_hi),
      .mismatch()
  );

  assign time_load_next = {time_load_hi_next, time_load_lo_next};

  // A write of ARM in the edge tick wins over the clear.
  assign time_arm_next = wr_hit[ADDR_TIME_CTRL[WORD_W+1:2]] ? wr_data[0] : time_arm && !time_loaded;

  brn_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(0)
  ) u_time_ctrl (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (time_arm_next),
      .q       (time_arm),
      .mismatch()
  );

endmodule
