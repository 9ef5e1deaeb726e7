// ============================================================================
// brn_cfg.v : configuration engine
// ============================================================================

`include "brn_defs.vh"

module brn_cfg (
    input  wire                         clk_free,
    input  wire                         tick_en,
    input  wire                         rst_n,
    input  wire                         init_done,
    output wire                         busy,
    output wire                         cfg_busy,
    // Registers
    input  wire [                  3:0] spi_div,
    input  wire [                 15:0] flash_timeout,
    // Period state
    input  wire                         cur_bank,
    input  wire                         cur_parity,
    input  wire                         boundary_pulse,
    input  wire                         half_closed_valid,
    input  wire                         half_closed_parity,
    // Flash pins
    output wire                         spi_sclk,
    output wire                         spi_cs_n,
    output wire                         spi_mosi,
    input  wire                         spi_miso,
    // Configuration write bus
    output wire                         cfg_wr_valid,
    input  wire                         cfg_wr_ready,
    output wire                         cfg_wr_bank,
    output wire [ `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    output wire [  `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    output wire [  `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    // Bank records and activation
    output wire                         rec_wr_valid,
    output wire                         rec_wr_bank,
    output wire [    `BRN_SOURCE_W-1:0] rec_wr_source,
    output wire [   `BRN_VERSION_W-1:0] rec_wr_version,
    output wire                         rec_wr_intact,
    output wire                         rec_wr_bad,
    output wire                         activate_valid,
    input  wire                         activate_ready,
    output wire                         activate_bank,
    output wire                         activate_safe,
    output wire                         swap_set_valid,
    output wire                         swap_clear_valid,
    input  wire                         reboot_req,
    output wire [                  9:0] boot_status,
    output wire                         boot_done_pulse,
    // Region reload
    input  wire                         reload_req_valid,
    output wire                         reload_req_ready,
    input  wire                         reload_req_bank,
    input  wire [                  4:0] reload_req_region,
    output wire                         reload_done_valid,
    output wire                         reload_done_ok,
    // Uploads
    input  wire                         upl_cmd_valid,
    input  wire [                  7:0] upl_cmd_op,
    input  wire [                 15:0] upl_cmd_value,
    output wire                         upl_cmd_accept,
    input  wire                         pb_req_valid,
    output wire                         pb_req_ready,
    input  wire                         pb_req_we,
    input  wire [   `BRN_PB_ADDR_W-1:0] pb_req_addr,
    input  wire [                 31:0] pb_req_wdata,
    output wire                         pb_rsp_valid,
    output wire [                 31:0] pb_rsp_data,
    output wire [`BRN_UPL_STATUS_W-1:0] upload_status,
    output wire [                 31:0] flash_crc,
    output wire                         upload_busy,
    output wire                         upload_done_pulse,
    // Scrub client
    input  wire                         s_scrub_valid,
    output wire                         s_scrub_ready,
    input  wire [`BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                         scrub_rsp_valid,
    output wire                         scrub_rsp_corrected,
    output wire                         scrub_rsp_uncorrectable,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    // Event log
    output wire                         m_log_valid,
    input  wire                         m_log_ready,
    output wire [ `BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                         log_drop_pulse
);

  // ---- Clock gate --------------------------------------------------------------------

  // Held inside the unit, so its clock tree starts at the clk_free pin. The
  // triplicated state and the bank-release wait stay on clk_free.
  wire clk;

  brn_clock_gate u_gate (
      .clk     (clk_free),
      .enable  (tick_en),
      .force_on(!rst_n),
      .gclk    (clk)
  );

  localparam [1:0] MODE_REGION = 2'd1;

  // ---- Flash settings -----------------------------------------------------------

  // The boot runs at the reset values of SPI_DIV and FLASH_TIMEOUT, and a write during
  // the boot acts from the next sequence on. BOOT_DONE is taken after its vote.
  wire        boot_done = boot_status[9];
  wire [ 3:0] spi_div_selected = boot_done ? spi_div : `BRN_SPI_DIV_RESET;
  wire [15:0] flash_timeout_selected = boot_done ? flash_timeout : `BRN_FLASH_TIMEOUT_RESET;

  // ---- Byte engine and sequencer ----------------------------------------------

  // A recovery restarts the byte engine and the sequencer, so no command is left half sent.
  wire        restart;
  wire        sub_rst_n = rst_n && !restart;

  wire        byte_valid;
  wire        byte_ready;
  wire [ 7:0] byte_data;
  wire        byte_capture;
  wire        release_valid;
  wire        release_ready;
  wire        rx_valid;
  wire [ 7:0] rx_data;
  wire        engine_selected;
  wire        engine_paused;
  wire        inside_byte;
  wire        sclk_low_next;
  wire        restart_wait;
  wire        restart_fill;
  wire        spi_recover;

  wire        seq_req_valid;
  wire        seq_req_ready;
  wire [ 1:0] seq_req_op;
  wire [23:0] seq_req_addr;
  wire [16:0] seq_req_count;
  wire        seq_abort;
  wire        data_valid;
  wire        data_ready;
  wire [ 7:0] data_byte;
  wire        tx_valid;
  wire        tx_ready;
  wire [ 7:0] tx_data;
  wire        seq_done;
  wire        seq_timeout;
  wire        seq_idle;
  wire        seq_writing;
  wire        seq_recover;

  brn_cfg_spi u_spi (
      .clk            (clk),
      .clk_free       (clk_free),
      .tick_en        (tick_en),
      .rst_n          (sub_rst_n),
      .spi_div        (spi_div_selected),
      .s_byte_valid   (byte_valid || restart_fill),
      .s_byte_ready   (byte_ready),
      .s_byte_data    (byte_valid ? byte_data : 8'hFF),
      .s_byte_capture (byte_valid && byte_capture),
      .s_release_valid(release_valid),
      .s_release_ready(release_ready),
      .rx_valid       (rx_valid),
      .rx_data        (rx_data),
      .selected       (engine_selected),
      .paused         (engine_paused),
      .inside_byte    (inside_byte),
      .sclk_low_next  (sclk_low_next),
      .recover        (spi_recover),
      .spi_sclk       (spi_sclk),
      .spi_cs_n       (spi_cs_n),
      .spi_mosi       (spi_mosi),
      .spi_miso       (spi_miso)
  );

  brn_cfg_seq u_seq (
      .clk            (clk),
      .clk_free       (clk_free),
      .tick_en        (tick_en),
      .rst_n          (sub_rst_n),
      .flash_timeout  (flash_timeout_selected),
      .s_req_valid    (seq_req_valid),
      .s_req_ready    (seq_req_ready),
      .s_req_op       (seq_req_op),
      .s_req_addr     (seq_req_addr),
      .s_req_count    (seq_req_count),
      .abort          (seq_abort),
      .fill           (restart_wait),
      .s_tx_valid     (tx_valid),
      .s_tx_ready     (tx_ready),
      .s_tx_data      (tx_data),
      .m_data_valid   (data_valid),
      .m_data_ready   (data_ready),
      .m_data         (data_byte),
      .done_valid     (seq_done),
      .done_timeout   (seq_timeout),
      .idle           (seq_idle),
      .writing        (seq_writing),
      .recover        (seq_recover),
      .m_byte_valid   (byte_valid),
      .m_byte_ready   (byte_ready),
      .m_byte_data    (byte_data),
      .m_byte_capture (byte_capture),
      .m_release_valid(release_valid),
      .m_release_ready(release_ready),
      .rx_valid       (rx_valid),
      .rx_data        (rx_data),
      .engine_selected(engine_selected),
      .engine_paused  (engine_paused)
  );

  // ---- Parser -------------------------------------------------------------------

  wire                      jobs_parse_start;
  wire [               1:0] jobs_parse_mode;
  wire                      jobs_parse_abort;
  wire                      reload_parse_start;
  wire                      reload_parse_abort;
  wire                      parse_ready;
  wire                      parse_done;
  wire [               2:0] parse_result;
  wire [`BRN_VERSION_W-1:0] parse_version;
  wire                      parse_idle;
  wire                      parse_recover;
  wire                      target;
  wire                      reload_bank;
  wire [               4:0] reload_region;
  wire                      upload_running;
  wire                      upload_data_ready;

  // The upload path takes the read data of its own CRC read.
  assign data_ready = upload_running ? upload_data_ready : parse_ready;

  brn_cfg_parse u_parse (
      .clk         (clk),
      .clk_free    (clk_free),
      .tick_en     (tick_en),
      .rst_n       (rst_n),
      .start       (jobs_parse_start || reload_parse_start),
      .start_mode  (reload_parse_start ? MODE_REGION : jobs_parse_mode),
      .start_bank  (reload_parse_start ? reload_bank : target),
      .start_region(reload_region),
      .abort       (jobs_parse_abort || reload_parse_abort || restart),
      .s_byte_valid(data_valid && !upload_running),
      .s_byte_ready(parse_ready),
      .s_byte_data (data_byte),
      .m_wr_valid  (cfg_wr_valid),
      .m_wr_ready  (cfg_wr_ready),
      .m_wr_bank   (cfg_wr_bank),
      .m_wr_table  (cfg_wr_table),
      .m_wr_addr   (cfg_wr_addr),
      .m_wr_data   (cfg_wr_data),
      .done_valid  (parse_done),
      .done_result (parse_result),
      .version     (parse_version),
      .idle        (parse_idle),
      .recover     (parse_recover)
  );

  // ---- Bank records and release tracking --------------------------------------

  wire                       jobs_rec_valid;
  wire                       jobs_rec_bank;
  wire [  `BRN_SOURCE_W-1:0] jobs_rec_source;
  wire [ `BRN_VERSION_W-1:0] jobs_rec_version;
  wire                       jobs_rec_intact;
  wire                       reload_rec_valid;
  wire [  `BRN_SOURCE_W-1:0] reload_rec_source;
  wire [ `BRN_VERSION_W-1:0] reload_rec_version;
  wire                       reload_rec_intact;
  wire                       upload_rec_valid;
  wire                       upload_rec_bank;
  wire [  `BRN_SOURCE_W-1:0] upload_rec_source;
  wire [ `BRN_VERSION_W-1:0] upload_rec_version;
  wire                       upload_rec_bad;
  wire                       jobs_swap_set;
  wire                       jobs_swap_clear;
  wire                       reload_swap_clear;

  wire [  `BRN_SOURCE_W-1:0] region_source;
  wire [ `BRN_VERSION_W-1:0] region_version;
  wire                       region_intact;
  wire                       unused_region_bad;
  wire [2*`BRN_RECORD_W-1:0] records;
  wire                       shadow_released;
  wire                       staged_waiting;
  wire                       staged;
  wire                       staged_bank;

  // The three writers never meet: reloads and uploads run only while the jobs wait.
  assign rec_wr_valid = jobs_rec_valid || reload_rec_valid || upload_rec_valid;
  assign rec_wr_bank = reload_rec_valid ? reload_bank : upload_rec_valid ? upload_rec_bank :
      jobs_rec_bank;
  assign rec_wr_source = reload_rec_valid ? reload_rec_source :
      upload_rec_valid ? upload_rec_source : jobs_rec_source;
  assign rec_wr_version = reload_rec_valid ? reload_rec_version :
      upload_rec_valid ? upload_rec_version : jobs_rec_version;
  assign rec_wr_intact = reload_rec_valid ? reload_rec_intact : !upload_rec_valid && jobs_rec_intact;
  assign rec_wr_bad = reload_rec_valid || (upload_rec_valid && upload_rec_bad);
  assign swap_set_valid = jobs_swap_set;
  assign swap_clear_valid = jobs_swap_clear || reload_swap_clear;

  brn_cfg_banks u_banks (
      .clk_free          (clk_free),
      .tick_en           (tick_en),
      .rst_n             (rst_n),
      .rec_valid         (rec_wr_valid),
      .rec_bank          (rec_wr_bank),
      .rec_source        (rec_wr_source),
      .rec_version       (rec_wr_version),
      .rec_intact        (rec_wr_intact),
      .rec_bad           (rec_wr_bad),
      .boundary_pulse    (boundary_pulse),
      .cur_parity        (cur_parity),
      .cur_bank          (cur_bank),
      .half_closed_valid (half_closed_valid),
      .half_closed_parity(half_closed_parity),
      .swap_set          (swap_set_valid),
      .swap_clear        (swap_clear_valid),
      .swap_bank         (target),
      .query_bank        (reload_bank),
      .query_source      (region_source),
      .query_version     (region_version),
      .query_intact      (region_intact),
      .query_bad         (unused_region_bad),
      .records           (records),
      .shadow_released   (shadow_released),
      .staged_waiting    (staged_waiting),
      .staged            (staged),
      .staged_bank       (staged_bank)
  );

  // ---- Jobs ---------------------------------------------------------------------

  wire jobs_busy;
  wire jobs_cfg_busy;
  wire stage_loading;
  wire jobs_seq_valid;
  wire [23:0] jobs_seq_addr;
  wire [16:0] jobs_seq_count;
  wire jobs_seq_abort;
  wire reload_start;
  wire reload_finished;
  wire reload_stage_b;
  wire reload_pending;
  wire reload_busy;
  wire reload_recover;
  wire stage_cmd;
  wire stage_cmd_done;
  wire [2:0] stage_cmd_result;
  wire upload_waiting;
  wire upload_grant;
  wire upload_recover;
  wire upload_gate_busy;
  wire jobs_log_valid;
  wire jobs_log_ready;
  wire [`BRN_LOG_W_ENTRY-1:0] jobs_log_data;
  wire reload_log_valid;
  wire reload_log_ready;
  wire [`BRN_LOG_W_ENTRY-1:0] reload_log_data;
  wire upload_log_valid;
  wire upload_log_ready;
  wire [`BRN_LOG_W_ENTRY-1:0] upload_log_data;

  wire sub_recover = spi_recover || seq_recover || parse_recover || reload_recover ||
      upload_recover;

  brn_cfg_jobs u_jobs (
      .clk             (clk),
      .clk_free        (clk_free),
      .tick_en         (tick_en),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .jobs_busy       (jobs_busy),
      .jobs_cfg_busy   (jobs_cfg_busy),
      .cur_bank        (cur_bank),
      .seq_req_valid   (jobs_seq_valid),
      .seq_req_addr    (jobs_seq_addr),
      .seq_req_count   (jobs_seq_count),
      .seq_abort       (jobs_seq_abort),
      .seq_done        (seq_done),
      .seq_timeout     (seq_timeout),
      .seq_idle        (seq_idle),
      .seq_writing     (seq_writing),
      .engine_selected (engine_selected),
      .inside_byte     (inside_byte),
      .sclk_low_next   (sclk_low_next),
      .restart_wait    (restart_wait),
      .restart_fill    (restart_fill),
      .parse_start     (jobs_parse_start),
      .parse_mode      (jobs_parse_mode),
      .parse_abort     (jobs_parse_abort),
      .parse_done      (parse_done),
      .parse_result    (parse_result),
      .parse_version   (parse_version),
      .parse_idle      (parse_idle),
      .cfg_wr_valid    (cfg_wr_valid),
      .target          (target),
      .shadow_released (shadow_released),
      .stage_loading   (stage_loading),
      .rec_wr_valid    (jobs_rec_valid),
      .rec_wr_bank     (jobs_rec_bank),
      .rec_wr_source   (jobs_rec_source),
      .rec_wr_version  (jobs_rec_version),
      .rec_wr_intact   (jobs_rec_intact),
      .swap_set_valid  (jobs_swap_set),
      .swap_clear_valid(jobs_swap_clear),
      .activate_valid  (activate_valid),
      .activate_ready  (activate_ready),
      .activate_safe   (activate_safe),
      .reboot_req      (reboot_req),
      .boot_status     (boot_status),
      .boot_done_pulse (boot_done_pulse),
      .reload_req_valid(reload_req_valid),
      .reload_req_ready(reload_req_ready),
      .reload_pending  (reload_pending),
      .reload_start    (reload_start),
      .reload_finished (reload_finished),
      .reload_stage_b  (reload_stage_b),
      .stage_cmd       (stage_cmd),
      .stage_cmd_done  (stage_cmd_done),
      .stage_cmd_result(stage_cmd_result),
      .upload_waiting  (upload_waiting),
      .upload_running  (upload_running),
      .upload_grant    (upload_grant),
      .sub_recover     (sub_recover),
      .restart         (restart),
      .m_log_valid     (jobs_log_valid),
      .m_log_ready     (jobs_log_ready),
      .m_log_data      (jobs_log_data),
      .log_drop_pulse  (log_drop_pulse)
  );

  assign activate_bank = target;

  // ---- Region reload ------------------------------------------------------------

  wire        reload_seq_valid;
  wire [23:0] reload_seq_addr;
  wire [16:0] reload_seq_count;
  wire        reload_seq_abort;

  brn_cfg_reload u_reload (
      .clk              (clk),
      .clk_free         (clk_free),
      .tick_en          (tick_en),
      .rst_n            (rst_n),
      .reload_busy      (reload_busy),
      .start            (reload_start),
      .finished         (reload_finished),
      .stage_b_request  (reload_stage_b),
      .pending          (reload_pending),
      .restart          (restart),
      .recover          (reload_recover),
      .reload_fire      (reload_req_valid && reload_req_ready),
      .reload_req_valid (reload_req_valid),
      .stage_loading    (stage_loading),
      .stage_bank       (target),
      .reload_req_bank  (reload_req_bank),
      .reload_req_region(reload_req_region),
      .reload_done_valid(reload_done_valid),
      .reload_done_ok   (reload_done_ok),
      .cur_bank         (cur_bank),
      .seq_req_valid    (reload_seq_valid),
      .seq_req_ready    (seq_req_ready),
      .seq_req_addr     (reload_seq_addr),
      .seq_req_count    (reload_seq_count),
      .seq_abort        (reload_seq_abort),
      .seq_done         (seq_done),
      .seq_timeout      (seq_timeout),
      .seq_idle         (seq_idle),
      .parse_start      (reload_parse_start),
      .parse_abort      (reload_parse_abort),
      .parse_done       (parse_done),
      .parse_result     (parse_result),
      .parse_idle       (parse_idle),
      .bank             (reload_bank),
      .region           (reload_region),
      .region_source    (region_source),
      .region_version   (region_version),
      .region_intact    (region_intact),
      .shadow_released  (shadow_released),
      .staged_waiting   (staged_waiting),
      .staged           (staged),
      .staged_bank      (staged_bank),
      .rec_wr_valid     (reload_rec_valid),
      .rec_wr_source    (reload_rec_source),
      .rec_wr_version   (reload_rec_version),
      .rec_wr_intact    (reload_rec_intact),
      .swap_clear_valid (reload_swap_clear),
      .m_log_valid      (reload_log_valid),
      .m_log_ready      (reload_log_ready),
      .m_log_data       (reload_log_data)
  );

  // ---- Uploads ------------------------------------------------------------------

  wire                        upload_seq_valid;
  wire [                 1:0] upload_seq_op;
  wire [                23:0] upload_seq_addr;
  wire [                16:0] upload_seq_count;

  wire [`BRN_ERR_COUNT_W-1:0] fn_corrected_next;
  wire [`BRN_ERR_COUNT_W-1:0] fn_uncorrectable_next;

  brn_cfg_upload u_upload (
      .clk                    (clk),
      .clk_free               (clk_free),
      .tick_en                (tick_en),
      .rst_n                  (rst_n),
      .upload_gate_busy       (upload_gate_busy),
      .engine_busy            (cfg_busy),
      .upl_cmd_valid          (upl_cmd_valid),
      .upl_cmd_op             (upl_cmd_op),
      .upl_cmd_value          (upl_cmd_value),
      .upl_cmd_accept         (upl_cmd_accept),
      .pb_req_valid           (pb_req_valid),
      .pb_req_ready           (pb_req_ready),
      .pb_req_we              (pb_req_we),
      .pb_req_addr            (pb_req_addr),
      .pb_req_wdata           (pb_req_wdata),
      .pb_rsp_valid           (pb_rsp_valid),
      .pb_rsp_data            (pb_rsp_data),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (s_scrub_ready),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .fn_corrected           (fn_corrected_next),
      .fn_uncorrectable       (fn_uncorrectable_next),
      .upload_status          (upload_status),
      .flash_crc              (flash_crc),
      .upload_busy            (upload_busy),
      .upload_done_pulse      (upload_done_pulse),
      .stage_cmd              (stage_cmd),
      .stage_cmd_done         (stage_cmd_done),
      .stage_cmd_result       (stage_cmd_result),
      .grant                  (upload_grant),
      .waiting                (upload_waiting),
      .running                (upload_running),
      .restart                (restart),
      .recover                (upload_recover),
      .records                (records),
      .rec_wr_valid           (upload_rec_valid),
      .rec_wr_bank            (upload_rec_bank),
      .rec_wr_source          (upload_rec_source),
      .rec_wr_version         (upload_rec_version),
      .rec_wr_bad             (upload_rec_bad),
      .seq_req_valid          (upload_seq_valid),
      .seq_req_ready          (seq_req_ready),
      .seq_req_op             (upload_seq_op),
      .seq_req_addr           (upload_seq_addr),
      .seq_req_count          (upload_seq_count),
      .seq_done               (seq_done),
      .seq_timeout            (seq_timeout),
      .s_data_valid           (data_valid),
      .s_data_ready           (upload_data_ready),
      .s_data                 (data_byte),
      .m_tx_valid             (tx_valid),
      .m_tx_ready             (tx_ready),
      .m_tx_data              (tx_data),
      .m_log_valid            (upload_log_valid),
      .m_log_ready            (upload_log_ready),
      .m_log_data             (upload_log_data)
  );

  // ---- Sequencer requests -------------------------------------------------------

  // One requester at a time: the jobs hand over to a reload or an upload and wait.
  assign seq_req_valid = jobs_seq_valid || reload_seq_valid || upload_seq_valid;
  assign seq_req_op = upload_seq_valid ? upload_seq_op : 2'd0;
  assign seq_req_addr = upload_seq_valid ? upload_seq_addr :
      reload_seq_valid ? reload_seq_addr : jobs_seq_addr;
  assign seq_req_count = upload_seq_valid ? upload_seq_count :
      reload_seq_valid ? reload_seq_count : jobs_seq_count;
  assign seq_abort = jobs_seq_abort || reload_seq_abort;

  // ---- Event log ----------------------------------------------------------------

  assign m_log_valid = jobs_log_valid || reload_log_valid || upload_log_valid;
  assign m_log_data = jobs_log_valid ? jobs_log_data :
      reload_log_valid ? reload_log_data : upload_log_data;
  assign jobs_log_ready = m_log_ready;
  assign reload_log_ready = m_log_ready && !jobs_log_valid;
  assign upload_log_ready = m_log_ready && !jobs_log_valid && !reload_log_valid;

  // ---- Status -------------------------------------------------------------------

  assign cfg_busy = jobs_cfg_busy || upload_busy || upload_waiting;
  assign busy = jobs_busy || reload_busy || upload_gate_busy;

  // ---- Functional error report ------------------------------------------------

  // The flags leave a register so that no unit input reaches them in the same tick. The
  // copies run on the free-running clock and load only in gated ticks, so they are
  // repaired while the gate is closed, as the engine's other copies are.
  brn_err_report u_err_report (
      .clk               (clk_free),
      .rst_n             (rst_n),
      .we                (tick_en),
      .corrected_next    (fn_corrected_next),
      .uncorrectable_next(fn_uncorrectable_next),
      .corrected         (fn_corrected),
      .uncorrectable     (fn_uncorrectable)
  );

endmodule
