// ============================================================================
// brn_sys_regs.v : triplicated register file and command decoder
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_regs #(
    parameter INDEX_W = 10
) (
    input  wire                                            clk,
    input  wire                                            rst_n,
    // Access from the bus slave
    input  wire                                            wr_valid,
    input  wire [                             INDEX_W-1:0] wr_index,
    input  wire [                                    31:0] wr_data,
    input  wire [                                     3:0] wr_strb,
    output wire                                            wr_error,
    input  wire                                            rd_valid,
    input  wire [                             INDEX_W-1:0] rd_index,
    output reg  [                                    31:0] rd_data,
    output wire                                            rd_error,
    output wire                                            wr_hold,
    output wire                                            rd_hold,
    // Status
    input  wire                                            init_seen,
    input  wire                                            processing_en,
    input  wire                                            cfg_busy,
    input  wire [                       `BRN_SOURCE_W-1:0] cur_source,
    input  wire                                            classifier_paused,
    input  wire                                            cur_parity,
    input  wire                                            cur_bank,
    input  wire                                            swap_pending,
    input  wire                                            deferred,
    input  wire [                   `BRN_PERIOD_NUM_W-1:0] period_num,
    input  wire [                        `BRN_MTIME_W-1:0] mission_time,
    input  wire [                         `BRN_TICK_W-1:0] local_tick,
    input  wire [                                    16:0] pps_status,
    input  wire [                                    31:0] rail_status,
    input  wire [                   `BRN_NUM_CHANNELS-1:0] latchup_mask,
    input  wire [                                    19:0] bank0_record,
    input  wire [                                    19:0] bank1_record,
    input  wire [                                     9:0] boot_status,
    input  wire [                                    31:0] act_ticks,
    input  wire [(`BRN_NUM_GATES+`BRN_NUM_SELECTS)*32-1:0] act_counts,
    input  wire [                                    31:0] scrub_status,
    input  wire [               32*`BRN_NUM_MEM_KINDS-1:0] mem_err_counts,
    input  wire [                                    31:0] scrub_pass_ticks,
    input  wire [                                    31:0] scrub_passes,
    input  wire [                                    31:0] upload_status,
    input  wire [                                    31:0] flash_crc,
    input  wire                                            upload_busy,
    input  wire [                                     4:0] queue_high_water,
    input  wire [                                     4:0] slot_high_water,
    // Hardware updates
    input  wire                                            time_loaded,
    input  wire                                            wdog_expire,
    input  wire [                                     9:0] irq_set,
    input  wire [                                     3:0] drop_count,
    input  wire                                            raw_cnt_valid,
    input  wire                                            raw_cnt_sent,
    input  wire                                            hk_skip_pulse,
    input  wire                                            second_tick,
    // Register values
    output wire                                            wdog_en,
    output wire                                            log_en,
    output wire                                            raw_en,
    output wire [                                    15:0] raw_rate,
    output wire [                                     7:0] raw_burst,
    output wire [                                    15:0] scrub_period,
    output wire                                            hk_due,
    output wire [                                    31:0] log_dropped,
    output wire [                                    31:0] raw_sent_total,
    output wire [                                    31:0] raw_dropped_total,
    output wire [                                    31:0] hk_skipped,
    output wire [                                     3:0] spi_div,
    output wire [                                    15:0] flash_timeout,
    output wire [                                     5:0] period_len,
    output wire [                                    23:0] pps_tol,
    output wire [                                    23:0] pps_tol_next,
    output wire [                        `BRN_MTIME_W-1:0] time_load_next,
    output wire                                            time_arm,
    output wire                                            time_arm_next,
    output wire [                      `BRN_SECONDS_W-1:0] wdog_limit,
    output wire [                   `BRN_NUM_CHANNELS-1:0] chan_en,
    output wire [                      `BRN_NUM_RAILS-1:0] rail_en,
    output wire [                                    47:0] rail_delta,
    output wire [                                    47:0] rail_on_step,
    output wire [                                    63:0] rail_chmask,
    output wire [                                   191:0] chan_step,
    output wire [                                    11:0] rail_tol,
    output wire [                                     6:0] rail_holdoff_ms,
    output wire [                                    11:0] rail_settle,
    output wire [                                    11:0] rail_mask_time,
    output wire [                                     7:0] rail_window,
    output wire [                                     3:0] rail_base_shift,
    // Pulses
    output wire                                            wdog_kick,
    output wire                                            act_clear,
    output wire                                            reboot_req,
    output wire                                            cmd_clear_valid,
    output wire                                            cmd_notice_valid,
    output wire [                         `BRN_RAIL_W-1:0] cmd_rail,
    output wire [                        `BRN_SENSE_W-1:0] cmd_value,
    output wire                                            irq,
    // Upload commands and page buffer
    output wire                                            upl_cmd_valid,
    output wire [                                     7:0] upl_cmd_op,
    output wire [                                    15:0] upl_cmd_value,
    input  wire                                            upl_cmd_accept,
    output wire                                            pb_req_valid,
    input  wire                                            pb_req_ready,
    output wire                                            pb_req_we,
    output wire [                                     5:0] pb_req_addr,
    output wire [                                    31:0] pb_req_wdata,
    input  wire                                            pb_rsp_valid,
    input  wire [                                    31:0] pb_rsp_data
);

  // ---- Register map ----------------------------------------------------------------

  localparam ADDR_W = INDEX_W + 2;

  localparam [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam [ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam [ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam [ADDR_W-1:0] ADDR_CTRL = 12'h00C;
  localparam [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam [ADDR_W-1:0] ADDR_COMMAND = 12'h018;
  localparam [ADDR_W-1:0] ADDR_SPI_DIV = 12'h01C;
  localparam [ADDR_W-1:0] ADDR_FLASH_TIMEOUT = 12'h020;
  localparam [ADDR_W-1:0] ADDR_PERIOD_LEN = 12'h024;
  localparam [ADDR_W-1:0] ADDR_PERIOD_NUM = 12'h028;
  localparam [ADDR_W-1:0] ADDR_PPS_TOL = 12'h02C;
  localparam [ADDR_W-1:0] ADDR_TIME_LOAD_LO = 12'h030;
  localparam [ADDR_W-1:0] ADDR_TIME_LOAD_HI = 12'h034;
  localparam [ADDR_W-1:0] ADDR_TIME_CTRL = 12'h038;
  localparam [ADDR_W-1:0] ADDR_MTIME_LO = 12'h03C;
  localparam [ADDR_W-1:0] ADDR_MTIME_HI = 12'h040;
  localparam [ADDR_W-1:0] ADDR_LOCAL_TICK = 12'h044;
  localparam [ADDR_W-1:0] ADDR_PPS_STATUS = 12'h048;
  localparam [ADDR_W-1:0] ADDR_WDOG_LIMIT = 12'h04C;
  localparam [ADDR_W-1:0] ADDR_WDOG_KICK = 12'h050;
  localparam [ADDR_W-1:0] ADDR_CHAN_EN = 12'h054;
  localparam [ADDR_W-1:0] ADDR_RAIL_EN = 12'h058;
  localparam [ADDR_W-1:0] ADDR_RAIL_STATUS = 12'h05C;
  localparam [ADDR_W-1:0] ADDR_LATCHUP_MASK = 12'h060;
  localparam [ADDR_W-1:0] ADDR_BANK0_RECORD = 12'h064;
  localparam [ADDR_W-1:0] ADDR_BANK1_RECORD = 12'h068;
  localparam [ADDR_W-1:0] ADDR_BOOT_STATUS = 12'h06C;
  localparam [ADDR_W-1:0] ADDR_LOG_DROPPED = 12'h070;
  localparam [ADDR_W-1:0] ADDR_ACT_TICKS = 12'h074;
  localparam [ADDR_W-1:0] ADDR_ACT_FIRST = 12'h078;
  localparam [ADDR_W-1:0] ADDR_ACT_LAST = 12'h094;
  localparam [ADDR_W-1:0] ADDR_ACT_CLEAR = 12'h098;
  localparam [ADDR_W-1:0] ADDR_SCRUB_STATUS = 12'h09C;
  localparam [ADDR_W-1:0] ADDR_RAIL_DELTA = 12'h0A0;
  localparam [ADDR_W-1:0] ADDR_RAIL_ON_STEP = 12'h0B0;
  localparam [ADDR_W-1:0] ADDR_RAIL_CHMASK = 12'h0C0;
  localparam [ADDR_W-1:0] ADDR_CHAN_STEP = 12'h0D0;
  localparam [ADDR_W-1:0] ADDR_CHAN_STEP_LAST = 12'h0EC;
  localparam [ADDR_W-1:0] ADDR_RAIL_TOL = 12'h0F0;
  localparam [ADDR_W-1:0] ADDR_RAIL_HOLDOFF = 12'h0F4;
  localparam [ADDR_W-1:0] ADDR_RAIL_SETTLE = 12'h0F8;
  localparam [ADDR_W-1:0] ADDR_RAIL_MASK_TIME = 12'h0FC;
  localparam [ADDR_W-1:0] ADDR_RAIL_WINDOW = 12'h100;
  localparam [ADDR_W-1:0] ADDR_RAIL_BASE_SHIFT = 12'h104;
  localparam [ADDR_W-1:0] ADDR_SCRUB_PASS_TICKS = 12'h108;
  localparam [ADDR_W-1:0] ADDR_SCRUB_PASSES = 12'h10C;
  localparam [ADDR_W-1:0] ADDR_MEM_ERR_FIRST = 12'h110;
  localparam [ADDR_W-1:0] ADDR_MEM_ERR_LAST = 12'h134;
  localparam [ADDR_W-1:0] ADDR_SCRUB_PERIOD = 12'h138;
  localparam [ADDR_W-1:0] ADDR_FLASH_CRC = 12'h140;
  localparam [ADDR_W-1:0] ADDR_UPLOAD_STATUS = 12'h144;
  localparam [ADDR_W-1:0] ADDR_RAW_RATE = 12'h150;
  localparam [ADDR_W-1:0] ADDR_RAW_BURST = 12'h154;
  localparam [ADDR_W-1:0] ADDR_HK_PERIOD = 12'h158;
  localparam [ADDR_W-1:0] ADDR_RAW_SENT_TOTAL = 12'h15C;
  localparam [ADDR_W-1:0] ADDR_RAW_DROPPED_TOTAL = 12'h160;
  localparam [ADDR_W-1:0] ADDR_HK_SKIPPED = 12'h164;
  localparam [ADDR_W-1:0] ADDR_HIGH_WATER = 12'h168;
  localparam [ADDR_W-1:0] ADDR_LAST = ADDR_HIGH_WATER;
  localparam [ADDR_W-1:0] ADDR_PAGE_FIRST = 12'h400;
  localparam [ADDR_W-1:0] ADDR_PAGE_LAST = 12'h4FC;

  localparam [31:0] ID_VALUE = 32'h4252_4E4E;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam [7:0] OP_REBOOT = 8'h01;
  localparam [7:0] OP_RAIL_CLEAR = 8'h10;
  localparam [7:0] OP_RAIL_NOTICE = 8'h11;
  localparam [7:0] OP_UPLOAD_FIRST = 8'h20;
  localparam [7:0] OP_UPLOAD_LAST = 8'h23;
  localparam [31:0] SCRUB_LOW = `BRN_SCRUB_PERIOD_MIN;
  localparam [31:0] SCRUB_HIGH = `BRN_SCRUB_PERIOD_MAX;
  localparam [2:0] RAIL_STATE_DEAD = 3'd5;

  localparam NUM_RAILS = `BRN_NUM_RAILS;

  function in_range;
    input [31:0] value;
    input [31:0] low;
    input [31:0] high;
    begin
      in_range = value >= low && value <= high;
    end
  endfunction

  function mapped;
    input [ADDR_W-1:0] addr;
    begin
      mapped = addr <= ADDR_RAIL_BASE_SHIFT || (addr >= ADDR_SCRUB_PASS_TICKS &&
          addr <= ADDR_SCRUB_PERIOD) || addr == ADDR_FLASH_CRC || addr == ADDR_UPLOAD_STATUS ||
          (addr >= ADDR_RAW_RATE && addr <= ADDR_HIGH_WATER) || (addr >= ADDR_PAGE_FIRST &&
          addr <= ADDR_PAGE_LAST);
    end
  endfunction

  // ---- Write checks ------------------------------------------------------------------

  wire [ADDR_W-1:0] wr_addr = {wr_index, 2'b00};

  wire [       7:0] cmd_opcode = wr_data[7:0];
  wire [       7:0] cmd_argument = wr_data[15:8];
  wire              cmd_arg_ok = cmd_argument < NUM_RAILS;
  wire [       2:0] cmd_rail_state = rail_status[{1'b0, cmd_argument[1:0], 2'b00}+:3];

  reg               wr_read_only;
  reg               wr_out_of_range;
  reg               cmd_accepted;
  wire              cmd_upload = cmd_opcode >= OP_UPLOAD_FIRST && cmd_opcode <= OP_UPLOAD_LAST;

  always @* begin
    cmd_accepted = 1'b0;
    case (cmd_opcode)
      OP_REBOOT:      cmd_accepted = !cfg_busy;
      OP_RAIL_CLEAR:  cmd_accepted = cmd_arg_ok && cmd_rail_state == RAIL_STATE_DEAD;
      OP_RAIL_NOTICE: cmd_accepted = cmd_arg_ok;
      default:        cmd_accepted = cmd_upload && upl_cmd_accept;
    endcase
  end

  always @* begin
    wr_read_only = 1'b0;
    case (wr_addr)
      ADDR_ID, ADDR_VERSION, ADDR_STATUS, ADDR_PERIOD_NUM, ADDR_MTIME_LO, ADDR_MTIME_HI,
      ADDR_LOCAL_TICK, ADDR_PPS_STATUS, ADDR_RAIL_STATUS, ADDR_LATCHUP_MASK,
      ADDR_BANK0_RECORD, ADDR_BANK1_RECORD, ADDR_BOOT_STATUS, ADDR_ACT_TICKS,
      ADDR_SCRUB_STATUS, ADDR_SCRUB_PASS_TICKS, ADDR_SCRUB_PASSES, ADDR_FLASH_CRC,
      ADDR_UPLOAD_STATUS, ADDR_RAW_SENT_TOTAL, ADDR_RAW_DROPPED_TOTAL, ADDR_HK_SKIPPED,
      ADDR_HIGH_WATER:
      wr_read_only = 1'b1;
      default:
      wr_read_only = (wr_addr >= ADDR_ACT_FIRST && wr_addr <= ADDR_ACT_LAST) ||
          (wr_addr >= ADDR_MEM_ERR_FIRST && wr_addr <= ADDR_MEM_ERR_LAST);
    endcase
  end

  always @* begin
    wr_out_of_range = 1'b0;
    case (wr_addr)
      ADDR_COMMAND:         wr_out_of_range = !cmd_accepted;
      ADDR_FLASH_TIMEOUT:   wr_out_of_range = !in_range(wr_data, 32'd1, 32'd65535);
      ADDR_PERIOD_LEN:      wr_out_of_range = !in_range(wr_data, 32'd1, 32'd60);
      ADDR_PPS_TOL:         wr_out_of_range = !in_range(wr_data, 32'd1, 32'd1000000);
      ADDR_WDOG_LIMIT:      wr_out_of_range = !in_range(wr_data, 32'd1, 32'd255);
      ADDR_RAIL_HOLDOFF:    wr_out_of_range = !in_range(wr_data, 32'd1, 32'd100);
      ADDR_RAIL_SETTLE:     wr_out_of_range = !in_range(wr_data, 32'd1, 32'd4095);
      ADDR_RAIL_MASK_TIME:  wr_out_of_range = !in_range(wr_data, 32'd1, 32'd4095);
      ADDR_RAIL_WINDOW:     wr_out_of_range = !in_range(wr_data, 32'd1, 32'd255);
      ADDR_RAIL_BASE_SHIFT: wr_out_of_range = !in_range(wr_data, 32'd1, 32'd8);
      ADDR_SCRUB_PERIOD:    wr_out_of_range = !in_range(wr_data, SCRUB_LOW, SCRUB_HIGH);
      ADDR_RAW_RATE:        wr_out_of_range = !in_range(wr_data, 32'd0, 32'd65535);
      ADDR_RAW_BURST:       wr_out_of_range = !in_range(wr_data, 32'd1, 32'd255);
      ADDR_HK_PERIOD:       wr_out_of_range = !in_range(wr_data, 32'd0, 32'd255);
      default:              wr_out_of_range = 1'b0;
    endcase
  end

  wire wr_refused = wr_strb != 4'hF || !mapped(wr_addr) || wr_read_only || wr_out_of_range;
  wire wr_ok = wr_valid && !wr_refused;

  assign wr_error = wr_valid && wr_refused;

  // One write strobe per register word
  localparam NUM_WORDS = (ADDR_LAST >> 2) + 1;
  localparam WORD_W = 7;

  wire [NUM_WORDS-1:0] wr_hit;

  genvar word;
  generate
    for (word = 0; word < NUM_WORDS; word = word + 1) begin : g_wr_hit
      localparam [INDEX_W-1:0] WORD = word;
      assign wr_hit[word] = wr_ok && wr_index == WORD;
    end
  endgenerate

  // ---- Control registers ---------------------------------------------------------------

  wire [2:0] ctrl_q;

  brn_tmr_reg #(
      .WIDTH      (3),
      .RESET_VALUE(0)
  ) u_ctrl (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_CTRL[WORD_W+1:2]]),
      .wdata   (wr_data[2:0]),
      .q       (ctrl_q),
      .mismatch()
  );

  assign wdog_en = ctrl_q[0];
  assign log_en  = ctrl_q[1];
  assign raw_en  = ctrl_q[2];

  wire [9:0] irq_enable_q;

  brn_tmr_reg #(
      .WIDTH      (10),
      .RESET_VALUE(0)
  ) u_irq_enable (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_IRQ_ENABLE[WORD_W+1:2]]),
      .wdata   (wr_data[9:0]),
      .q       (irq_enable_q),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (4),
      .RESET_VALUE(1)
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
      .RESET_VALUE(512)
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

  wire [7:0] hk_period;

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
      .WIDTH      (16),
      .RESET_VALUE(`BRN_SCRUB_PERIOD_RESET)
  ) u_scrub_period (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (wr_hit[ADDR_SCRUB_PERIOD[WORD_W+1:2]]),
      .wdata   (wr_data[15:0]),
      .q       (scrub_period),
      .mismatch()
  );

  // ---- Time load ---------------------------------------------------------------------

  // The next values go to the time unit, because a load takes the values that
  // the registers hold in the edge tick and is decided one tick earlier.
  wire [31:0] time_load_lo_q;
  wire [31:0] time_load_hi_q;
  wire [31:0] time_load_lo_next = wr_hit[ADDR_TIME_LOAD_LO[WORD_W+1:2]] ? wr_data : time_load_lo_q;
  wire [31:0] time_load_hi_next = wr_hit[ADDR_TIME_LOAD_HI[WORD_W+1:2]] ? wr_data : time_load_hi_q;

  brn_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(0)
  ) u_time_load_lo (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (time_load_lo_next),
      .q       (time_load_lo_q),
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
      .q       (time_load_hi_q),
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

  // ---- Rail supervisor registers ---------------------------------------------------------

  brn_sys_rail_regs #(
      .INDEX_W(INDEX_W)
  ) u_rail (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_ok          (wr_ok),
      .wr_index       (wr_index),
      .wr_data        (wr_data[27:0]),
      .rail_delta     (rail_delta),
      .rail_on_step   (rail_on_step),
      .rail_chmask    (rail_chmask),
      .chan_step      (chan_step),
      .rail_tol       (rail_tol),
      .rail_holdoff_ms(rail_holdoff_ms),
      .rail_settle    (rail_settle),
      .rail_mask_time (rail_mask_time),
      .rail_window    (rail_window),
      .rail_base_shift(rail_base_shift)
  );

  // ---- Interrupts and dropped entries ------------------------------------------------------

  wire [ 9:0] irq_status_q;
  wire [31:0] dropped_q;

  brn_sys_status #(
      .INDEX_W(INDEX_W)
  ) u_status (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_ok            (wr_ok),
      .wr_index         (wr_index),
      .wr_data          (wr_data[9:0]),
      .irq_set          (irq_set),
      .drop_count       (drop_count),
      .raw_cnt_valid    (raw_cnt_valid),
      .raw_cnt_sent     (raw_cnt_sent),
      .hk_skip_pulse    (hk_skip_pulse),
      .second_tick      (second_tick),
      .hk_period        (hk_period),
      .irq_status       (irq_status_q),
      .log_dropped      (dropped_q),
      .raw_sent_total   (raw_sent_total),
      .raw_dropped_total(raw_dropped_total),
      .hk_skipped       (hk_skipped),
      .hk_due           (hk_due)
  );

  assign log_dropped = dropped_q;

  assign irq = |(irq_status_q & irq_enable_q);

  // ---- Commands -----------------------------------------------------------------------------

  // Command pulses leave one tick after the write. They are triplicated so that
  // an upset cannot issue a command.
  localparam PULSE_W = 3 + `BRN_RAIL_W + `BRN_SENSE_W;

  wire command_ok = wr_hit[ADDR_COMMAND[WORD_W+1:2]];
  wire reboot_now = (command_ok && cmd_opcode == OP_REBOOT) || (wdog_expire && !cfg_busy);
  wire clear_now = command_ok && cmd_opcode == OP_RAIL_CLEAR;
  wire notice_now = command_ok && cmd_opcode == OP_RAIL_NOTICE;
  wire [`BRN_RAIL_W-1:0] cmd_rail_q;
  wire [`BRN_SENSE_W-1:0] cmd_value_q;

  brn_tmr_reg #(
      .WIDTH      (PULSE_W),
      .RESET_VALUE(0)
  ) u_pulses (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .wdata({
        reboot_now,
        clear_now,
        notice_now,
        command_ok ? cmd_argument[`BRN_RAIL_W-1:0] : cmd_rail_q,
        command_ok ? wr_data[16+:`BRN_SENSE_W] : cmd_value_q
      }),
      .q({reboot_req, cmd_clear_valid, cmd_notice_valid, cmd_rail_q, cmd_value_q}),
      .mismatch()
  );

  assign cmd_rail  = cmd_rail_q;
  assign cmd_value = cmd_value_q;

  // Upload commands go out in the execution tick, because the engine's accept
  // is judged in that tick.
  assign upl_cmd_valid = command_ok && cmd_upload;
  assign upl_cmd_op    = cmd_opcode;
  assign upl_cmd_value = wr_data[31:16];
  assign wdog_kick = wr_hit[ADDR_WDOG_KICK[WORD_W+1:2]];
  assign act_clear = wr_hit[ADDR_ACT_CLEAR[WORD_W+1:2]];

  // ---- Page buffer -------------------------------------------------------------------------

  // Page buffer accesses stay in their execution tick until the engine answers.
  // A write goes first when both channels wait, and a read is issued once.
  wire [ADDR_W-1:0] rd_addr = {rd_index, 2'b00};
  wire wr_page = wr_addr >= ADDR_PAGE_FIRST && wr_addr <= ADDR_PAGE_LAST;
  wire rd_page = rd_addr >= ADDR_PAGE_FIRST && rd_addr <= ADDR_PAGE_LAST;
  wire page_write = wr_valid && wr_page && wr_strb == 4'hF;
  wire page_read = rd_valid && rd_page;
  reg read_issued_reg;

  wire page_read_request = page_read && !read_issued_reg && !page_write;
  wire page_read_taken = page_read_request && pb_req_ready;
  wire page_read_done = page_read && pb_rsp_valid && (read_issued_reg || page_read_taken);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_issued_reg <= 1'b0;
    end else if (page_read_done || !page_read) begin
      read_issued_reg <= 1'b0;
    end else if (page_read_taken) begin
      read_issued_reg <= 1'b1;
    end
  end

  assign pb_req_valid = page_write || page_read_request;
  assign pb_req_we    = page_write;
  assign pb_req_addr  = page_write ? wr_index[5:0] : rd_index[5:0];
  assign pb_req_wdata = wr_data;

  assign wr_hold      = page_write && !pb_req_ready;
  assign rd_hold      = page_read && !page_read_done;

  // ---- Read path --------------------------------------------------------------------------

  wire [31:0] status_word = {
    19'd0,
    upload_busy,
    irq_status_q[8],
    deferred,
    swap_pending,
    cur_bank,
    cur_parity,
    classifier_paused,
    cur_source,
    cfg_busy,
    processing_en && cur_source == `BRN_SOURCE_SAFE,
    processing_en,
    init_seen
  };

  // MTIME_LO reads latch the high word for the following MTIME_HI read.
  reg [31:0] mtime_hi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mtime_hi_reg <= 32'd0;
    end else if (rd_valid && rd_addr == ADDR_MTIME_LO) begin
      mtime_hi_reg <= mission_time[63:32];
    end
  end

  // Both groups span eight words, so the word number is the index modulo 8.
  wire [ 2:0] step_word = rd_index[2:0] - ADDR_CHAN_STEP[4:2];
  wire [ 2:0] act_word = rd_index[2:0] - ADDR_ACT_FIRST[4:2];
  wire [ 3:0] mem_err_word = rd_index[3:0] - ADDR_MEM_ERR_FIRST[5:2];
  wire [ 1:0] rail_word = rd_addr[3:2];
  wire [23:0] step_pair = chan_step[24*step_word+:24];

  always @* begin
    rd_data = 32'd0;
    case (rd_addr)
      ADDR_ID:                rd_data = ID_VALUE;
      ADDR_VERSION:           rd_data = VERSION_VALUE;
      ADDR_STATUS:            rd_data = status_word;
      ADDR_CTRL:              rd_data = {29'd0, ctrl_q};
      ADDR_IRQ_STATUS:        rd_data = {22'd0, irq_status_q};
      ADDR_IRQ_ENABLE:        rd_data = {22'd0, irq_enable_q};
      ADDR_SPI_DIV:           rd_data = {28'd0, spi_div};
      ADDR_FLASH_TIMEOUT:     rd_data = {16'd0, flash_timeout};
      ADDR_PERIOD_LEN:        rd_data = {26'd0, period_len};
      ADDR_PERIOD_NUM:        rd_data = period_num;
      ADDR_PPS_TOL:           rd_data = {8'd0, pps_tol};
      ADDR_TIME_LOAD_LO:      rd_data = time_load_lo_q;
      ADDR_TIME_LOAD_HI:      rd_data = time_load_hi_q;
      ADDR_TIME_CTRL:         rd_data = {31'd0, time_arm};
      ADDR_MTIME_LO:          rd_data = mission_time[31:0];
      ADDR_MTIME_HI:          rd_data = mtime_hi_reg;
      ADDR_LOCAL_TICK:        rd_data = local_tick;
      ADDR_PPS_STATUS:        rd_data = {15'd0, pps_status};
      ADDR_WDOG_LIMIT:        rd_data = {24'd0, wdog_limit};
      ADDR_CHAN_EN:           rd_data = {16'd0, chan_en};
      ADDR_RAIL_EN:           rd_data = {28'd0, rail_en};
      ADDR_RAIL_STATUS:       rd_data = rail_status;
      ADDR_LATCHUP_MASK:      rd_data = {16'd0, latchup_mask};
      ADDR_BANK0_RECORD:      rd_data = {bank0_record[19:4], 12'd0, bank0_record[3:0]};
      ADDR_BANK1_RECORD:      rd_data = {bank1_record[19:4], 12'd0, bank1_record[3:0]};
      ADDR_BOOT_STATUS:       rd_data = {22'd0, boot_status & 10'h377};
      ADDR_LOG_DROPPED:       rd_data = dropped_q;
      ADDR_ACT_TICKS:         rd_data = act_ticks;
      ADDR_SCRUB_STATUS:      rd_data = scrub_status;
      ADDR_RAIL_TOL:          rd_data = {20'd0, rail_tol};
      ADDR_RAIL_HOLDOFF:      rd_data = {25'd0, rail_holdoff_ms};
      ADDR_RAIL_SETTLE:       rd_data = {20'd0, rail_settle};
      ADDR_RAIL_MASK_TIME:    rd_data = {20'd0, rail_mask_time};
      ADDR_RAIL_WINDOW:       rd_data = {24'd0, rail_window};
      ADDR_RAIL_BASE_SHIFT:   rd_data = {28'd0, rail_base_shift};
      ADDR_SCRUB_PASS_TICKS:  rd_data = scrub_pass_ticks;
      ADDR_SCRUB_PASSES:      rd_data = scrub_passes;
      ADDR_SCRUB_PERIOD:      rd_data = {16'd0, scrub_period};
      ADDR_FLASH_CRC:         rd_data = flash_crc;
      ADDR_UPLOAD_STATUS:     rd_data = upload_status;
      ADDR_RAW_RATE:          rd_data = {16'd0, raw_rate};
      ADDR_RAW_BURST:         rd_data = {24'd0, raw_burst};
      ADDR_HK_PERIOD:         rd_data = {24'd0, hk_period};
      ADDR_RAW_SENT_TOTAL:    rd_data = raw_sent_total;
      ADDR_RAW_DROPPED_TOTAL: rd_data = raw_dropped_total;
      ADDR_HK_SKIPPED:        rd_data = hk_skipped;
      ADDR_HIGH_WATER:        rd_data = {19'd0, slot_high_water, 3'd0, queue_high_water};
      default: begin
        if (rd_addr >= ADDR_ACT_FIRST && rd_addr <= ADDR_ACT_LAST) begin
          rd_data = act_counts[32*act_word+:32];
        end else if (rd_addr >= ADDR_RAIL_DELTA && rd_addr < ADDR_RAIL_ON_STEP) begin
          rd_data = {20'd0, rail_delta[12*rail_word+:12]};
        end else if (rd_addr >= ADDR_RAIL_ON_STEP && rd_addr < ADDR_RAIL_CHMASK) begin
          rd_data = {20'd0, rail_on_step[12*rail_word+:12]};
        end else if (rd_addr >= ADDR_RAIL_CHMASK && rd_addr < ADDR_CHAN_STEP) begin
          rd_data = {16'd0, rail_chmask[16*rail_word+:16]};
        end else if (rd_addr >= ADDR_CHAN_STEP && rd_addr <= ADDR_CHAN_STEP_LAST) begin
          rd_data = {4'd0, step_pair[23:12], 4'd0, step_pair[11:0]};
        end else if (rd_addr >= ADDR_MEM_ERR_FIRST && rd_addr <= ADDR_MEM_ERR_LAST) begin
          rd_data = mem_err_counts[32*mem_err_word+:32];
        end else if (rd_page) begin
          rd_data = pb_rsp_data;
        end
      end
    endcase
  end

  assign rd_error = !mapped(rd_addr);

endmodule
