// ============================================================================
// brn_sys.v : system unit, registers, time, periods and power
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             pps,
    input  wire                             init_done,
    output wire                             irq,
    // AXI4-Lite slave
    input  wire                             s_axil_awvalid,
    output wire                             s_axil_awready,
    input  wire [                     11:0] s_axil_awaddr,
    input  wire                             s_axil_wvalid,
    output wire                             s_axil_wready,
    input  wire [                     31:0] s_axil_wdata,
    input  wire [                      3:0] s_axil_wstrb,
    output wire                             s_axil_bvalid,
    input  wire                             s_axil_bready,
    output wire [                      1:0] s_axil_bresp,
    input  wire                             s_axil_arvalid,
    output wire                             s_axil_arready,
    input  wire [                     11:0] s_axil_araddr,
    output wire                             s_axil_rvalid,
    input  wire                             s_axil_rready,
    output wire [                     31:0] s_axil_rdata,
    output wire [                      1:0] s_axil_rresp,
    // System bus
    output wire [          `BRN_TICK_W-1:0] local_tick,
    output wire [         `BRN_MTIME_W-1:0] mission_time,
    output wire                             second_tick,
    output wire                             cur_parity,
    output wire                             cur_bank,
    output wire                             processing_en,
    output wire                             boundary_pulse,
    output wire [                      1:0] bank_usable,
    output wire [    `BRN_NUM_CHANNELS-1:0] chan_active,
    output wire                             log_en,
    // Configuration engine
    input  wire                             rec_wr_valid,
    input  wire                             rec_wr_bank,
    input  wire [        `BRN_SOURCE_W-1:0] rec_wr_source,
    input  wire [       `BRN_VERSION_W-1:0] rec_wr_version,
    input  wire                             rec_wr_intact,
    input  wire                             rec_wr_bad,
    input  wire                             activate_valid,
    output wire                             activate_ready,
    input  wire                             activate_bank,
    input  wire                             activate_safe,
    input  wire                             swap_set_valid,
    input  wire                             swap_clear_valid,
    output wire                             reboot_req,
    input  wire                             cfg_busy,
    input  wire [                      9:0] boot_status,
    input  wire                             boot_done_pulse,
    output wire [                      3:0] spi_div,
    output wire [                     15:0] flash_timeout,
    // Histogram, classifier and telemetry
    input  wire [                      1:0] half_free,
    input  wire                             classifier_paused,
    input  wire                             weight_ue_pulse,
    input  wire                             hist_sent_pulse,
    input  wire                             hdr_parity,
    output wire [ `BRN_PERIOD_RECORD_W-1:0] hdr_record,
    output wire [    `BRN_NUM_CHANNELS-1:0] hdr_chan_mask,
    input  wire [                     31:0] scrub_status,
    // Scrub registers
    input  wire [32*`BRN_NUM_MEM_KINDS-1:0] mem_err_counts,
    input  wire [                     31:0] scrub_pass_ticks,
    input  wire [                     31:0] scrub_passes,
    input  wire                             scrub_slow_pulse,
    output wire [  `BRN_SCRUB_PERIOD_W-1:0] scrub_period,
    // Upload commands and page buffer
    output wire                             upl_cmd_valid,
    output wire [                      7:0] upl_cmd_op,
    output wire [                     15:0] upl_cmd_value,
    input  wire                             upl_cmd_accept,
    output wire                             pb_req_valid,
    input  wire                             pb_req_ready,
    output wire                             pb_req_we,
    output wire [                      5:0] pb_req_addr,
    output wire [                     31:0] pb_req_wdata,
    input  wire                             pb_rsp_valid,
    input  wire [                     31:0] pb_rsp_data,
    input  wire [                     31:0] upload_status,
    input  wire [                     31:0] flash_crc,
    input  wire                             upload_busy,
    input  wire                             upload_done_pulse,
    // Telemetry
    output wire                             raw_en,
    output wire [                     15:0] raw_rate,
    output wire [                      7:0] raw_burst,
    output wire [ 2*`BRN_BANK_RECORD_W-1:0] bank_records,
    input  wire                             raw_cnt_valid,
    input  wire                             raw_cnt_sent,
    output wire                             hk_due,
    input  wire                             hk_skip_pulse,
    output wire [       `BRN_HK_DATA_W-1:0] hk_data,
    input  wire [                      4:0] queue_high_water,
    input  wire [                      4:0] slot_high_water,
    input  wire [                     47:0] rail_current,
    input  wire [                     47:0] rail_baseline,
    input  wire [                     31:0] rail_trips,
    // Latch-up supervisor
    output wire [       `BRN_NUM_RAILS-1:0] rail_en_req,
    output wire [    `BRN_NUM_CHANNELS-1:0] chan_en_req,
    output wire [                     47:0] rail_delta,
    output wire [                     47:0] rail_on_step,
    output wire [                     63:0] rail_chmask,
    output wire [                    191:0] chan_step,
    output wire [                     11:0] rail_tol,
    output wire [                      6:0] rail_holdoff_ms,
    output wire [                     11:0] rail_settle,
    output wire [                     11:0] rail_mask_time,
    output wire [                      7:0] rail_window,
    output wire [                      3:0] rail_base_shift,
    output wire                             cmd_clear_valid,
    output wire                             cmd_notice_valid,
    output wire [          `BRN_RAIL_W-1:0] cmd_rail,
    output wire [         `BRN_SENSE_W-1:0] cmd_value,
    input  wire [    `BRN_NUM_CHANNELS-1:0] latchup_mask,
    input  wire [                     31:0] rail_status,
    input  wire                             rail_dead_pulse,
    // Event log
    output wire                             m_log_valid,
    input  wire                             m_log_ready,
    output wire [                     31:0] m_log_data,
    input  wire [ `BRN_NUM_LOG_SOURCES-1:0] log_drop_pulse,
    // Power
    input  wire [       `BRN_NUM_GATES-1:0] gate_request,
    input  wire [     `BRN_NUM_SELECTS-1:0] sram_select
);

  localparam INDEX_W = 10;
  localparam NUM_COUNTS = `BRN_NUM_GATES + `BRN_NUM_SELECTS;

  localparam IRQ_WATCHDOG = 0;
  localparam IRQ_BOOT_DONE = 1;
  localparam IRQ_SAFE_MODE = 2;
  localparam IRQ_RAIL_OFF = 3;
  localparam IRQ_LOG_DROP = 4;
  localparam IRQ_PPS_JUMP = 5;
  localparam IRQ_WEIGHT_UE = 6;
  localparam IRQ_HIST_READY = 7;
  localparam IRQ_SCRUB_SLOW = 8;
  localparam IRQ_UPLOAD_DONE = 9;

  localparam [7:0] UNIT_CODE = `BRN_LOG_SRC_SYS;

  // ---- Bus slave ------------------------------------------------------------------

  wire               init_seen;
  wire               wr_valid;
  wire [INDEX_W-1:0] wr_index;
  wire [       31:0] wr_data;
  wire [        3:0] wr_strb;
  wire               wr_error;
  wire               rd_valid;
  wire [INDEX_W-1:0] rd_index;
  wire [       31:0] rd_data;
  wire               rd_error;
  wire               wr_hold;
  wire               rd_hold;
  wire [        1:0] fsm_recover;

  brn_sys_axil #(
      .ADDR_W (12),
      .INDEX_W(INDEX_W)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .active        (init_seen),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_valid      (wr_valid),
      .wr_index      (wr_index),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_error      (wr_error),
      .wr_hold       (wr_hold),
      .rd_valid      (rd_valid),
      .rd_index      (rd_index),
      .rd_data       (rd_data),
      .rd_error      (rd_error),
      .rd_hold       (rd_hold),
      .fsm_recover   (fsm_recover)
  );

  // ---- Register file ---------------------------------------------------------------

  wire                            wdog_en;
  wire    [                  5:0] period_len;
  wire    [                 23:0] pps_tol;
  wire    [                 23:0] pps_tol_next;
  wire    [     `BRN_MTIME_W-1:0] time_load_next;
  wire                            time_arm;
  wire                            time_arm_next;
  wire    [   `BRN_SECONDS_W-1:0] wdog_limit;
  wire                            wdog_kick;
  wire                            act_clear;

  wire                            time_loaded;
  wire                            pps_jump;
  wire    [   `BRN_LOG_ARG_W-1:0] pps_jump_count;
  wire    [                 16:0] pps_status;
  wire                            wdog_expire;
  wire    [   `BRN_SECONDS_W-1:0] wdog_count;
  wire    [                 31:0] log_dropped;
  wire    [                 31:0] raw_sent_total;
  wire    [                 31:0] raw_dropped_total;
  wire    [                 31:0] hk_skipped;

  wire    [`BRN_PERIOD_NUM_W-1:0] period_num;
  wire                            swap_pending;
  wire                            deferred;
  wire    [    `BRN_SOURCE_W-1:0] cur_source;
  wire    [                 19:0] bank0_record;
  wire    [                 19:0] bank1_record;
  wire                            defer_start;
  wire    [   `BRN_LOG_ARG_W-1:0] defer_arg;
  wire                            activated;
  wire    [   `BRN_LOG_ARG_W-1:0] activate_arg;
  wire                            safe_entered;

  wire    [                 31:0] act_ticks;
  wire    [    NUM_COUNTS*32-1:0] act_counts;
  wire    [                  2:0] sys_drop_count;

  // Drops of this unit and of the other sources
  reg     [                  3:0] drop_count;
  integer                         source;

  always @* begin
    drop_count = {1'b0, sys_drop_count};
    for (source = 0; source < `BRN_NUM_LOG_SOURCES; source = source + 1) begin
      drop_count = drop_count + {3'd0, log_drop_pulse[source]};
    end
  end

  wire [9:0] irq_set;

  assign irq_set[IRQ_WATCHDOG] = wdog_expire;
  assign irq_set[IRQ_BOOT_DONE] = boot_done_pulse;
  assign irq_set[IRQ_SAFE_MODE] = safe_entered;
  assign irq_set[IRQ_RAIL_OFF] = rail_dead_pulse;
  assign irq_set[IRQ_LOG_DROP] = drop_count != 4'd0;
  assign irq_set[IRQ_PPS_JUMP] = pps_jump;
  assign irq_set[IRQ_WEIGHT_UE] = weight_ue_pulse;
  assign irq_set[IRQ_HIST_READY] = hist_sent_pulse;
  assign irq_set[IRQ_SCRUB_SLOW] = scrub_slow_pulse;
  assign irq_set[IRQ_UPLOAD_DONE] = upload_done_pulse;

  brn_sys_regs #(
      .INDEX_W(INDEX_W)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_valid         (wr_valid),
      .wr_index         (wr_index),
      .wr_data          (wr_data),
      .wr_strb          (wr_strb),
      .wr_error         (wr_error),
      .rd_valid         (rd_valid),
      .rd_index         (rd_index),
      .rd_data          (rd_data),
      .rd_error         (rd_error),
      .wr_hold          (wr_hold),
      .rd_hold          (rd_hold),
      .init_seen        (init_seen),
      .processing_en    (processing_en),
      .cfg_busy         (cfg_busy),
      .cur_source       (cur_source),
      .classifier_paused(classifier_paused),
      .cur_parity       (cur_parity),
      .cur_bank         (cur_bank),
      .swap_pending     (swap_pending),
      .deferred         (deferred),
      .period_num       (period_num),
      .mission_time     (mission_time),
      .local_tick       (local_tick),
      .pps_status       (pps_status),
      .rail_status      (rail_status),
      .latchup_mask     (latchup_mask),
      .bank0_record     (bank0_record),
      .bank1_record     (bank1_record),
      .boot_status      (boot_status),
      .act_ticks        (act_ticks),
      .act_counts       (act_counts),
      .scrub_status     (scrub_status),
      .mem_err_counts   (mem_err_counts),
      .scrub_pass_ticks (scrub_pass_ticks),
      .scrub_passes     (scrub_passes),
      .upload_status    (upload_status),
      .flash_crc        (flash_crc),
      .upload_busy      (upload_busy),
      .queue_high_water (queue_high_water),
      .slot_high_water  (slot_high_water),
      .time_loaded      (time_loaded),
      .wdog_expire      (wdog_expire),
      .irq_set          (irq_set),
      .drop_count       (drop_count),
      .raw_cnt_valid    (raw_cnt_valid),
      .raw_cnt_sent     (raw_cnt_sent),
      .hk_skip_pulse    (hk_skip_pulse),
      .second_tick      (second_tick),
      .wdog_en          (wdog_en),
      .log_en           (log_en),
      .raw_en           (raw_en),
      .raw_rate         (raw_rate),
      .raw_burst        (raw_burst),
      .scrub_period     (scrub_period),
      .hk_due           (hk_due),
      .log_dropped      (log_dropped),
      .raw_sent_total   (raw_sent_total),
      .raw_dropped_total(raw_dropped_total),
      .hk_skipped       (hk_skipped),
      .spi_div          (spi_div),
      .flash_timeout    (flash_timeout),
      .period_len       (period_len),
      .pps_tol          (pps_tol),
      .pps_tol_next     (pps_tol_next),
      .time_load_next   (time_load_next),
      .time_arm         (time_arm),
      .time_arm_next    (time_arm_next),
      .wdog_limit       (wdog_limit),
      .chan_en          (chan_en_req),
      .rail_en          (rail_en_req),
      .rail_delta       (rail_delta),
      .rail_on_step     (rail_on_step),
      .rail_chmask      (rail_chmask),
      .chan_step        (chan_step),
      .rail_tol         (rail_tol),
      .rail_holdoff_ms  (rail_holdoff_ms),
      .rail_settle      (rail_settle),
      .rail_mask_time   (rail_mask_time),
      .rail_window      (rail_window),
      .rail_base_shift  (rail_base_shift),
      .wdog_kick        (wdog_kick),
      .act_clear        (act_clear),
      .reboot_req       (reboot_req),
      .cmd_clear_valid  (cmd_clear_valid),
      .cmd_notice_valid (cmd_notice_valid),
      .cmd_rail         (cmd_rail),
      .cmd_value        (cmd_value),
      .irq              (irq),
      .upl_cmd_valid    (upl_cmd_valid),
      .upl_cmd_op       (upl_cmd_op),
      .upl_cmd_value    (upl_cmd_value),
      .upl_cmd_accept   (upl_cmd_accept),
      .pb_req_valid     (pb_req_valid),
      .pb_req_ready     (pb_req_ready),
      .pb_req_we        (pb_req_we),
      .pb_req_addr      (pb_req_addr),
      .pb_req_wdata     (pb_req_wdata),
      .pb_rsp_valid     (pb_rsp_valid),
      .pb_rsp_data      (pb_rsp_data)
  );

  // The channel mask is registered, so that no path runs from the latch-up mask
  // input to a port. It is triplicated, because a flip would open a latched channel.
  brn_tmr_reg #(
      .WIDTH      (`BRN_NUM_CHANNELS),
      .RESET_VALUE({`BRN_NUM_CHANNELS{1'b0}})
  ) u_chan_active (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (chan_en_req & ~latchup_mask),
      .q       (chan_active),
      .mismatch()
  );

  // ---- Time -------------------------------------------------------------------------

  brn_sys_time u_time (
      .clk           (clk),
      .rst_n         (rst_n),
      .pps           (pps),
      .pps_tol       (pps_tol),
      .pps_tol_next  (pps_tol_next),
      .time_load_next(time_load_next),
      .time_arm      (time_arm),
      .time_arm_next (time_arm_next),
      .wdog_en       (wdog_en),
      .wdog_limit    (wdog_limit),
      .wdog_kick     (wdog_kick),
      .local_tick    (local_tick),
      .mission_time  (mission_time),
      .second_tick   (second_tick),
      .time_loaded   (time_loaded),
      .pps_jump      (pps_jump),
      .pps_jump_count(pps_jump_count),
      .pps_status    (pps_status),
      .wdog_expire   (wdog_expire),
      .wdog_count    (wdog_count)
  );

  // ---- Periods ----------------------------------------------------------------------

  wire [`BRN_PERIOD_RECORD_W-1:0] hdr_record_now;
  wire [   `BRN_NUM_CHANNELS-1:0] hdr_chan_mask_now;

  brn_sys_period u_period (
      .clk             (clk),
      .rst_n           (rst_n),
      .second_tick     (second_tick),
      .local_tick      (local_tick),
      .mission_time    (mission_time),
      .period_len      (period_len),
      .chan_active     (chan_active),
      .half_free       (half_free),
      .rec_wr_valid    (rec_wr_valid),
      .rec_wr_bank     (rec_wr_bank),
      .rec_wr_source   (rec_wr_source),
      .rec_wr_version  (rec_wr_version),
      .rec_wr_intact   (rec_wr_intact),
      .rec_wr_bad      (rec_wr_bad),
      .activate_valid  (activate_valid),
      .activate_ready  (activate_ready),
      .activate_bank   (activate_bank),
      .activate_safe   (activate_safe),
      .swap_set_valid  (swap_set_valid),
      .swap_clear_valid(swap_clear_valid),
      .cur_parity      (cur_parity),
      .cur_bank        (cur_bank),
      .processing_en   (processing_en),
      .boundary_pulse  (boundary_pulse),
      .period_num      (period_num),
      .swap_pending    (swap_pending),
      .deferred        (deferred),
      .bank_usable     (bank_usable),
      .cur_source      (cur_source),
      .bank0_record    (bank0_record),
      .bank1_record    (bank1_record),
      .hdr_parity      (hdr_parity),
      .hdr_record      (hdr_record_now),
      .hdr_chan_mask   (hdr_chan_mask_now),
      .defer_start     (defer_start),
      .defer_arg       (defer_arg),
      .activated       (activated),
      .activate_arg    (activate_arg),
      .safe_entered    (safe_entered)
  );

  // The record of hdr_parity is registered, so that no path runs from hdr_parity to
  // a port. The telemetry unit reads it after its four header words, so at least
  // four ticks after it sets the parity.
  reg [`BRN_PERIOD_RECORD_W-1:0] hdr_record_reg;
  reg [   `BRN_NUM_CHANNELS-1:0] hdr_chan_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_record_reg    <= {`BRN_PERIOD_RECORD_W{1'b0}};
      hdr_chan_mask_reg <= {`BRN_NUM_CHANNELS{1'b0}};
    end else begin
      hdr_record_reg    <= hdr_record_now;
      hdr_chan_mask_reg <= hdr_chan_mask_now;
    end
  end

  assign hdr_record    = hdr_record_reg;
  assign hdr_chan_mask = hdr_chan_mask_reg;

  // ---- Event log --------------------------------------------------------------------

  wire [`BRN_LOG_ARG_W-1:0] fsm_recover_arg = {14'd0, fsm_recover, UNIT_CODE};

  brn_sys_log u_log (
      .clk            (clk),
      .rst_n          (rst_n),
      .pps_jump       (pps_jump),
      .pps_jump_arg   (pps_jump_count),
      .time_loaded    (time_loaded),
      .wdog_expire    (wdog_expire),
      .defer_start    (defer_start),
      .defer_arg      (defer_arg),
      .fsm_recover    (|fsm_recover),
      .fsm_recover_arg(fsm_recover_arg),
      .activated      (activated),
      .activate_arg   (activate_arg),
      .m_log_valid    (m_log_valid),
      .m_log_ready    (m_log_ready),
      .m_log_data     (m_log_data),
      .drop_count     (sys_drop_count)
  );

  // ---- Housekeeping data ------------------------------------------------------------

  // Words from other units are registered before they join the housekeeping data,
  // so that no path runs from an input port to hk_data.
  localparam HK_INPUT_W = 10 + 5 + 5 + 32 * `BRN_NUM_MEM_KINDS + 32 + 32 + 32 + 48 + 48 +
      `BRN_NUM_CHANNELS + 32;

  reg [                      9:0] hk_boot_status_reg;
  reg [                      4:0] hk_queue_high_reg;
  reg [                      4:0] hk_slot_high_reg;
  reg [32*`BRN_NUM_MEM_KINDS-1:0] hk_mem_err_reg;
  reg [                     31:0] hk_scrub_status_reg;
  reg [                     31:0] hk_scrub_passes_reg;
  reg [                     31:0] hk_rail_trips_reg;
  reg [                     47:0] hk_rail_baseline_reg;
  reg [                     47:0] hk_rail_current_reg;
  reg [    `BRN_NUM_CHANNELS-1:0] hk_latchup_mask_reg;
  reg [                     31:0] hk_rail_status_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      {hk_boot_status_reg, hk_queue_high_reg, hk_slot_high_reg, hk_mem_err_reg,
       hk_scrub_status_reg, hk_scrub_passes_reg, hk_rail_trips_reg, hk_rail_baseline_reg,
       hk_rail_current_reg, hk_latchup_mask_reg, hk_rail_status_reg} <= {HK_INPUT_W{1'b0}};
    end else begin
      hk_boot_status_reg   <= boot_status;
      hk_queue_high_reg    <= queue_high_water;
      hk_slot_high_reg     <= slot_high_water;
      hk_mem_err_reg       <= mem_err_counts;
      hk_scrub_status_reg  <= scrub_status;
      hk_scrub_passes_reg  <= scrub_passes;
      hk_rail_trips_reg    <= rail_trips;
      hk_rail_baseline_reg <= rail_baseline;
      hk_rail_current_reg  <= rail_current;
      hk_latchup_mask_reg  <= latchup_mask;
      hk_rail_status_reg   <= rail_status;
    end
  end

  wire [31:0] boot_word = {22'd0, hk_boot_status_reg & 10'h377};
  wire [31:0] bank0_word = {bank0_record[19:4], 12'd0, bank0_record[3:0]};
  wire [31:0] bank1_word = {bank1_record[19:4], 12'd0, bank1_record[3:0]};
  wire [31:0] high_water_word = {19'd0, hk_slot_high_reg, 3'd0, hk_queue_high_reg};

  assign bank_records = {bank1_record, bank0_record};

  assign hk_data = {
    act_counts[9*32+:32],
    act_counts[8*32+:32],
    hk_mem_err_reg[32*`BRN_MEM_ANOMALY+:32],
    hk_skipped,
    raw_dropped_total,
    raw_sent_total,
    log_dropped,
    high_water_word,
    act_counts[8*32-1:0],
    act_ticks,
    hk_scrub_passes_reg,
    hk_mem_err_reg[32*`BRN_MEM_ANOMALY-1:0],
    hk_scrub_status_reg,
    hk_rail_trips_reg,
    4'd0,
    hk_rail_baseline_reg[47:36],
    4'd0,
    hk_rail_baseline_reg[35:24],
    4'd0,
    hk_rail_baseline_reg[23:12],
    4'd0,
    hk_rail_baseline_reg[11:0],
    4'd0,
    hk_rail_current_reg[47:36],
    4'd0,
    hk_rail_current_reg[35:24],
    4'd0,
    hk_rail_current_reg[23:12],
    4'd0,
    hk_rail_current_reg[11:0],
    16'd0,
    hk_latchup_mask_reg,
    hk_rail_status_reg,
    24'd0,
    wdog_count,
    15'd0,
    pps_status,
    bank1_word,
    bank0_word,
    boot_word,
    period_num
  };

  // ---- Power ------------------------------------------------------------------------

  brn_sys_power u_power (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_request(gate_request),
      .sram_select (sram_select),
      .act_clear   (act_clear),
      .act_ticks   (act_ticks),
      .act_counts  (act_counts)
  );

endmodule
