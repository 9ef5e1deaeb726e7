// ============================================================================
// brn_cfg.v : configuration engine, boot, staging and region reload
// ============================================================================

`include "brn_defs.vh"

module brn_cfg (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        init_done,
    output wire                        busy,
    output wire                        cfg_busy,
    // Registers
    input  wire [                 3:0] spi_div,
    input  wire [                15:0] flash_timeout,
    // Period state
    input  wire                        cur_bank,
    input  wire                        cur_parity,
    input  wire                        boundary_pulse,
    input  wire                        half_closed_valid,
    input  wire                        half_closed_parity,
    // Flash pins
    output wire                        spi_sclk,
    output wire                        spi_cs_n,
    output wire                        spi_mosi,
    input  wire                        spi_miso,
    // Configuration write bus
    output wire                        cfg_wr_valid,
    input  wire                        cfg_wr_ready,
    output wire                        cfg_wr_bank,
    output wire [`BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    output wire [ `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    output wire [ `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    // Bank records and activation
    output wire                        rec_wr_valid,
    output wire                        rec_wr_bank,
    output wire [   `BRN_SOURCE_W-1:0] rec_wr_source,
    output wire [  `BRN_VERSION_W-1:0] rec_wr_version,
    output wire                        rec_wr_intact,
    output wire                        rec_wr_bad,
    output wire                        activate_valid,
    input  wire                        activate_ready,
    output wire                        activate_bank,
    output wire                        activate_safe,
    output wire                        swap_set_valid,
    output wire                        swap_clear_valid,
    input  wire                        reboot_req,
    output wire [                 9:0] boot_status,
    output wire                        boot_done_pulse,
    // Region reload
    input  wire                        reload_req_valid,
    output wire                        reload_req_ready,
    input  wire                        reload_req_bank,
    input  wire [                 4:0] reload_req_region,
    output wire                        reload_done_valid,
    output wire                        reload_done_ok,
    // Event log
    output wire                        m_log_valid,
    input  wire                        m_log_ready,
    output wire [`BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                        log_drop_pulse
);

  // ---- Codes ------------------------------------------------------------------

  localparam [1:0] MODE_IMAGE = 2'd0;
  localparam [1:0] MODE_REGION = 2'd1;
  localparam [1:0] MODE_SAFE = 2'd2;

  localparam [2:0] RESULT_NONE = 3'd0;
  localparam [2:0] RESULT_GOOD = 3'd1;
  localparam [2:0] RESULT_TIMEOUT = 3'd5;

  localparam [1:0] JOB_BOOT = 2'd0;
  localparam [1:0] JOB_STAGE = 2'd1;
  localparam [1:0] JOB_RELOAD = 2'd2;

  localparam [23:0] REGION_TABLE_OFFSET = `BRN_HEADER_BYTES + `BRN_PARAM_BYTES + `BRN_NETWORK_BYTES;
  localparam [23:0] NETWORK_OFFSET = `BRN_HEADER_BYTES + `BRN_PARAM_BYTES;
  localparam [13:0] IMAGE_COUNT = `BRN_IMAGE_BYTES;
  localparam [13:0] PARAM_COUNT = `BRN_PARAM_BYTES;
  localparam [13:0] REGION_COUNT = `BRN_REGION_ROWS * `BRN_ROW_BYTES;
  localparam [23:0] LOG_UNIT = `BRN_LOG_SRC_CFG;

  // ---- States -----------------------------------------------------------------

  localparam STATE_W = 5;
  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_CLEAR = 5'd1;
  localparam [STATE_W-1:0] ST_RELEASE = 5'd2;
  localparam [STATE_W-1:0] ST_LOAD = 5'd3;
  localparam [STATE_W-1:0] ST_LOAD_RUN = 5'd4;
  localparam [STATE_W-1:0] ST_LOAD_TIMEOUT = 5'd5;
  localparam [STATE_W-1:0] ST_LOAD_BAD = 5'd6;
  localparam [STATE_W-1:0] ST_LOAD_GOOD = 5'd7;
  localparam [STATE_W-1:0] ST_SAFE = 5'd8;
  localparam [STATE_W-1:0] ST_SAFE_RUN = 5'd9;
  localparam [STATE_W-1:0] ST_SAFE_LOG = 5'd10;
  localparam [STATE_W-1:0] ST_ACTIVATE = 5'd11;
  localparam [STATE_W-1:0] ST_FINISH = 5'd12;
  localparam [STATE_W-1:0] ST_RL_CHECK = 5'd13;
  localparam [STATE_W-1:0] ST_RL_START = 5'd14;
  localparam [STATE_W-1:0] ST_RL_REQ = 5'd15;
  localparam [STATE_W-1:0] ST_RL_RUN = 5'd16;
  localparam [STATE_W-1:0] ST_RL_TIMEOUT = 5'd17;
  localparam [STATE_W-1:0] ST_RL_RETRY = 5'd18;
  localparam [STATE_W-1:0] ST_RL_BAD = 5'd19;
  localparam [STATE_W-1:0] ST_RL_FAIL = 5'd20;
  localparam [STATE_W-1:0] ST_RESTART = 5'd21;

  reg  [       STATE_W-1:0] state_reg;
  reg  [       STATE_W-1:0] state_next;

  // ---- Sub-blocks -------------------------------------------------------------

  // A recovered sub-block restarts every sub-block, so no command is left half sent.
  reg                       restart_reg;
  wire                      sub_rst_n = rst_n && !restart_reg;

  wire                      byte_valid;
  wire                      byte_ready;
  wire [               7:0] byte_data;
  wire                      byte_capture;
  wire                      release_valid;
  wire                      release_ready;
  wire                      rx_valid;
  wire [               7:0] rx_data;
  wire                      engine_selected;
  wire                      engine_paused;
  wire                      spi_recover;

  reg                       seq_req_valid;
  wire                      seq_req_ready;
  reg  [              23:0] seq_req_addr;
  reg  [              13:0] seq_req_count;
  reg                       seq_abort;
  wire                      data_valid;
  wire                      data_ready;
  wire [               7:0] data_byte;
  wire                      seq_done;
  wire                      seq_timeout;
  wire                      seq_idle;
  wire                      seq_recover;

  reg                       parse_start;
  reg  [               1:0] parse_mode;
  reg                       parse_abort;
  wire                      parse_done;
  wire [               2:0] parse_result;
  wire [`BRN_VERSION_W-1:0] parse_version;
  wire                      parse_idle;
  wire                      parse_recover;

  brn_cfg_spi u_spi (
      .clk            (clk),
      .rst_n          (sub_rst_n),
      .spi_div        (spi_div),
      .s_byte_valid   (byte_valid),
      .s_byte_ready   (byte_ready),
      .s_byte_data    (byte_data),
      .s_byte_capture (byte_capture),
      .s_release_valid(release_valid),
      .s_release_ready(release_ready),
      .rx_valid       (rx_valid),
      .rx_data        (rx_data),
      .selected       (engine_selected),
      .paused         (engine_paused),
      .recover        (spi_recover),
      .spi_sclk       (spi_sclk),
      .spi_cs_n       (spi_cs_n),
      .spi_mosi       (spi_mosi),
      .spi_miso       (spi_miso)
  );

  brn_cfg_seq u_seq (
      .clk            (clk),
      .rst_n          (sub_rst_n),
      .flash_timeout  (flash_timeout),
      .s_req_valid    (seq_req_valid),
      .s_req_ready    (seq_req_ready),
      .s_req_addr     (seq_req_addr),
      .s_req_count    (seq_req_count),
      .abort          (seq_abort),
      .m_data_valid   (data_valid),
      .m_data_ready   (data_ready),
      .m_data         (data_byte),
      .done_valid     (seq_done),
      .done_timeout   (seq_timeout),
      .idle           (seq_idle),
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

  reg       target_reg;
  reg [4:0] region_reg;
  reg       region_bank_reg;

  brn_cfg_parse u_parse (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (parse_start),
      .start_mode  (parse_mode),
      .start_bank  (target_reg),
      .start_region(region_reg),
      .abort       (parse_abort || restart_reg),
      .s_byte_valid(data_valid),
      .s_byte_ready(data_ready),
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

  reg                       rec_valid_reg;
  reg                       rec_valid_next;
  reg                       rec_bank_reg;
  reg                       rec_bank_next;
  reg  [ `BRN_SOURCE_W-1:0] rec_source_reg;
  reg  [ `BRN_SOURCE_W-1:0] rec_source_next;
  reg  [`BRN_VERSION_W-1:0] rec_version_reg;
  reg  [`BRN_VERSION_W-1:0] rec_version_next;
  reg                       rec_intact_reg;
  reg                       rec_intact_next;
  reg                       rec_bad_reg;
  reg                       rec_bad_next;
  reg                       swap_set_reg;
  reg                       swap_set_next;
  reg                       swap_clear_reg;
  reg                       swap_clear_next;

  wire [ `BRN_SOURCE_W-1:0] region_source;
  wire [`BRN_VERSION_W-1:0] region_version;
  wire                      region_intact;
  wire                      shadow_released;
  wire                      staged_waiting;
  wire                      shadow = !cur_bank;

  brn_cfg_banks u_banks (
      .clk               (clk),
      .rst_n             (rst_n),
      .rec_valid         (rec_valid_reg),
      .rec_bank          (rec_bank_reg),
      .rec_source        (rec_source_reg),
      .rec_version       (rec_version_reg),
      .rec_intact        (rec_intact_reg),
      .boundary_pulse    (boundary_pulse),
      .cur_parity        (cur_parity),
      .cur_bank          (cur_bank),
      .half_closed_valid (half_closed_valid),
      .half_closed_parity(half_closed_parity),
      .swap_set          (swap_set_reg),
      .swap_clear        (swap_clear_reg),
      .swap_bank         (target_reg),
      .query_bank        (region_bank_reg),
      .query_source      (region_source),
      .query_version     (region_version),
      .query_intact      (region_intact),
      .shadow_released   (shadow_released),
      .staged_waiting    (staged_waiting)
  );

  // ---- Control registers ------------------------------------------------------

  reg [1:0] job_reg;
  reg [1:0] job_next;
  reg target_next;
  reg [4:0] region_next;
  reg region_bank_next;
  reg [`BRN_SOURCE_W-1:0] source_reg;
  reg [`BRN_SOURCE_W-1:0] source_next;
  reg b_only_reg;
  reg b_only_next;
  reg attempt_reg;
  reg attempt_next;
  reg phase_reg;
  reg phase_next;
  reg [2:0] result_reg;
  reg [2:0] result_next;
  reg parse_seen_reg;
  reg parse_seen_next;
  reg seq_seen_reg;
  reg seq_seen_next;
  reg timeout_seen_reg;
  reg timeout_seen_next;
  reg abort_sent_reg;
  reg abort_sent_next;

  reg boot_done_reg;
  reg boot_done_next;
  reg safe_reg;
  reg safe_next;
  reg [2:0] result_a_reg;
  reg [2:0] result_a_next;
  reg [2:0] result_b_reg;
  reg [2:0] result_b_next;
  reg boot_pulse_reg;
  reg boot_pulse_next;

  reg reboot_pending_reg;
  reg reboot_pending_next;
  reg stage_b_pending_reg;
  reg stage_b_pending_next;
  reg reload_pending_reg;
  reg reload_pending_next;
  reg reload_done_reg;
  reg reload_done_next;
  reg reload_ok_reg;
  reg reload_ok_next;

  reg activate_reg;
  reg activate_next;
  reg activate_safe_reg;
  reg activate_safe_next;

  reg log_valid_reg;
  reg log_valid_next;
  reg [`BRN_LOG_W_ENTRY-1:0] log_data_reg;
  reg [`BRN_LOG_W_ENTRY-1:0] log_data_next;
  reg log_drop_reg;
  reg log_drop_next;
  reg restart_next;

  wire log_free = !log_valid_reg;
  wire sub_recover = spi_recover || seq_recover || parse_recover;
  wire reload_accept_state = (state_reg == ST_IDLE) || (state_reg == ST_RELEASE);
  wire reload_fire = reload_req_valid && reload_req_ready;
  wire run_idle = seq_idle && parse_idle && !restart_reg;

  wire region_flash = (region_source == `BRN_SOURCE_A) || (region_source == `BRN_SOURCE_B);

  // ---- Flash addresses --------------------------------------------------------

  // Offsets stay below the 64 KiB slot size, so the slot base is ORed in.
  wire [23:0] slot_base = (source_reg == `BRN_SOURCE_B) ? `BRN_IMAGE_B_ADDR : `BRN_IMAGE_A_ADDR;
  wire [4:0] region_row_group = region_reg - 1'b1;
  wire [23:0] region_offset = (region_reg == 5'd0) ? `BRN_HEADER_BYTES :
      NETWORK_OFFSET + {10'd0, region_row_group, 9'd0} + {13'd0, region_row_group, 6'd0};
  wire [23:0] entry_offset = REGION_TABLE_OFFSET + {17'd0, region_reg, 2'd0};

  // ---- Log entries ------------------------------------------------------------

  wire [`BRN_LOG_W_ENTRY-1:0] entry_good = {`BRN_EV_BOOT_GOOD, parse_version, 6'd0, source_reg};
  wire [`BRN_LOG_W_ENTRY-1:0] entry_bad = {`BRN_EV_IMAGE_BAD, 19'd0, result_reg, source_reg};
  wire [`BRN_LOG_W_ENTRY-1:0] entry_timeout = {`BRN_EV_FLASH_TIMEOUT, 24'd0};
  wire [`BRN_LOG_W_ENTRY-1:0] entry_safe = {`BRN_EV_SAFE_MODE, 24'd0};
  wire [`BRN_LOG_W_ENTRY-1:0] entry_recover = {`BRN_EV_FSM_RECOVER, LOG_UNIT};

  // ---- Next state -------------------------------------------------------------

  always @* begin
    state_next           = state_reg;
    job_next             = job_reg;
    target_next          = target_reg;
    region_next          = region_reg;
    region_bank_next     = region_bank_reg;
    source_next          = source_reg;
    b_only_next          = b_only_reg;
    attempt_next         = attempt_reg;
    phase_next           = phase_reg;
    result_next          = result_reg;
    parse_seen_next      = parse_seen_reg || parse_done;
    seq_seen_next        = seq_seen_reg || seq_done;
    timeout_seen_next    = timeout_seen_reg || (seq_done && seq_timeout);
    abort_sent_next      = abort_sent_reg;
    boot_done_next       = boot_done_reg;
    safe_next            = safe_reg;
    result_a_next        = result_a_reg;
    result_b_next        = result_b_reg;
    boot_pulse_next      = 1'b0;
    reboot_pending_next  = reboot_pending_reg || reboot_req;
    stage_b_pending_next = stage_b_pending_reg;
    reload_pending_next  = reload_pending_reg || reload_fire;
    reload_done_next     = 1'b0;
    reload_ok_next       = reload_ok_reg;
    activate_next        = activate_reg;
    activate_safe_next   = activate_safe_reg;
    rec_valid_next       = 1'b0;
    rec_bank_next        = rec_bank_reg;
    rec_source_next      = rec_source_reg;
    rec_version_next     = rec_version_reg;
    rec_intact_next      = rec_intact_reg;
    rec_bad_next         = rec_bad_reg;
    swap_set_next        = 1'b0;
    swap_clear_next      = 1'b0;
    log_valid_next       = log_valid_reg && !m_log_ready;
    log_data_next        = log_data_reg;
    log_drop_next        = 1'b0;
    restart_next         = 1'b0;
    seq_req_valid        = 1'b0;
    seq_req_addr         = slot_base;
    seq_req_count        = IMAGE_COUNT;
    seq_abort            = 1'b0;
    parse_start          = 1'b0;
    parse_mode           = MODE_IMAGE;
    parse_abort          = 1'b0;

    if (reload_fire) begin
      region_bank_next = reload_req_bank;
      region_next      = reload_req_region;
    end

    case (state_reg)
      ST_IDLE: begin
        if (!boot_done_reg) begin
          if (init_done) begin
            job_next      = JOB_BOOT;
            target_next   = 1'b0;
            source_next   = `BRN_SOURCE_A;
            result_a_next = RESULT_NONE;
            result_b_next = RESULT_NONE;
            safe_next     = 1'b0;
            state_next    = ST_LOAD;
          end
        end else if (reload_pending_reg) begin
          job_next   = JOB_RELOAD;
          state_next = ST_RL_CHECK;
        end else if ((stage_b_pending_reg || reboot_pending_reg) && !restart_reg) begin
          job_next      = JOB_STAGE;
          b_only_next   = stage_b_pending_reg;
          source_next   = stage_b_pending_reg ? `BRN_SOURCE_B : `BRN_SOURCE_A;
          result_a_next = RESULT_NONE;
          result_b_next = RESULT_NONE;
          state_next    = ST_CLEAR;
        end
      end

      // ---- Staging into the shadow bank ----------------------------------------

      ST_CLEAR: begin
        swap_clear_next = 1'b1;
        state_next      = ST_RELEASE;
      end

      ST_RELEASE: begin
        if (reload_pending_reg) begin
          state_next = ST_IDLE;
        end else if (shadow_released && !reload_req_valid) begin
          target_next = shadow;
          state_next  = ST_LOAD;
        end
      end

      // ---- Image load -----------------------------------------------------------

      ST_LOAD: begin
        if (run_idle) begin
          rec_valid_next    = 1'b1;
          rec_bank_next     = target_reg;
          rec_source_next   = `BRN_SOURCE_NONE;
          rec_version_next  = {`BRN_VERSION_W{1'b0}};
          rec_intact_next   = 1'b0;
          rec_bad_next      = 1'b0;
          seq_req_valid     = 1'b1;
          parse_start       = 1'b1;
          parse_mode        = MODE_IMAGE;
          parse_seen_next   = 1'b0;
          seq_seen_next     = 1'b0;
          timeout_seen_next = 1'b0;
          abort_sent_next   = 1'b0;
          state_next        = ST_LOAD_RUN;
        end
      end

      ST_LOAD_RUN: begin
        if (parse_done) result_next = parse_result;
        if (timeout_seen_reg) begin
          parse_abort = 1'b1;
          result_next = RESULT_TIMEOUT;
          state_next  = ST_LOAD_TIMEOUT;
        end else if (parse_seen_reg && seq_seen_reg) begin
          state_next = (result_reg == RESULT_GOOD) ? ST_LOAD_GOOD : ST_LOAD_BAD;
        end else if (parse_seen_reg && result_reg != RESULT_GOOD && !abort_sent_reg) begin
          seq_abort       = 1'b1;
          abort_sent_next = 1'b1;
        end
      end

      ST_LOAD_TIMEOUT: begin
        if (log_free) begin
          log_valid_next = 1'b1;
          log_data_next  = entry_timeout;
          state_next     = ST_LOAD_BAD;
        end
      end

      ST_LOAD_BAD: begin
        if (log_free) begin
          log_valid_next = 1'b1;
          log_data_next  = entry_bad;
          if (source_reg == `BRN_SOURCE_A) result_a_next = result_reg;
          else result_b_next = result_reg;
          if (source_reg == `BRN_SOURCE_A) begin
            source_next = `BRN_SOURCE_B;
            state_next  = ST_LOAD;
          end else if (job_reg == JOB_BOOT) begin
            state_next = ST_SAFE;
          end else begin
            state_next = ST_FINISH;
          end
        end
      end

      ST_LOAD_GOOD: begin
        if (log_free) begin
          log_valid_next   = 1'b1;
          log_data_next    = entry_good;
          rec_valid_next   = 1'b1;
          rec_bank_next    = target_reg;
          rec_source_next  = source_reg;
          rec_version_next = parse_version;
          rec_intact_next  = 1'b1;
          rec_bad_next     = 1'b0;
          if (source_reg == `BRN_SOURCE_A) result_a_next = RESULT_GOOD;
          else result_b_next = RESULT_GOOD;
          if (job_reg == JOB_BOOT) begin
            activate_next      = 1'b1;
            activate_safe_next = 1'b0;
            state_next         = ST_ACTIVATE;
          end else begin
            swap_set_next = 1'b1;
            state_next    = ST_FINISH;
          end
        end
      end

      // ---- Safe set ---------------------------------------------------------------

      ST_SAFE: begin
        if (parse_idle) begin
          parse_start     = 1'b1;
          parse_mode      = MODE_SAFE;
          parse_seen_next = 1'b0;
          state_next      = ST_SAFE_RUN;
        end
      end

      ST_SAFE_RUN: begin
        if (parse_seen_reg) state_next = ST_SAFE_LOG;
      end

      ST_SAFE_LOG: begin
        if (log_free) begin
          log_valid_next     = 1'b1;
          log_data_next      = entry_safe;
          rec_valid_next     = 1'b1;
          rec_bank_next      = target_reg;
          rec_source_next    = `BRN_SOURCE_SAFE;
          rec_version_next   = {`BRN_VERSION_W{1'b0}};
          rec_intact_next    = 1'b0;
          rec_bad_next       = 1'b0;
          safe_next          = 1'b1;
          activate_next      = 1'b1;
          activate_safe_next = 1'b1;
          state_next         = ST_ACTIVATE;
        end
      end

      // ---- Activation and completion ------------------------------------------------

      ST_ACTIVATE: begin
        if (activate_ready) begin
          activate_next = 1'b0;
          state_next    = ST_FINISH;
        end
      end

      ST_FINISH: begin
        boot_pulse_next = 1'b1;
        if (job_reg == JOB_BOOT) boot_done_next = 1'b1;
        if (job_reg == JOB_STAGE && b_only_reg) stage_b_pending_next = 1'b0;
        if (job_reg == JOB_STAGE && !b_only_reg) reboot_pending_next = 1'b0;
        b_only_next = 1'b0;
        state_next  = ST_IDLE;
      end

      // ---- Region reload ------------------------------------------------------------

      ST_RL_CHECK: begin
        attempt_next = 1'b0;
        source_next  = region_source;
        target_next  = region_bank_reg;
        state_next   = (region_flash && region_intact) ? ST_RL_START : ST_RL_FAIL;
      end

      ST_RL_START: begin
        if (run_idle) begin
          parse_start = 1'b1;
          parse_mode  = MODE_REGION;
          phase_next  = 1'b0;
          state_next  = ST_RL_REQ;
        end
      end

      ST_RL_REQ: begin
        seq_req_valid     = 1'b1;
        seq_req_addr      = slot_base | (phase_reg ? region_offset : entry_offset);
        seq_req_count     = !phase_reg ? 14'd4 : (region_reg == 5'd0) ? PARAM_COUNT : REGION_COUNT;
        seq_seen_next     = 1'b0;
        timeout_seen_next = 1'b0;
        abort_sent_next   = 1'b0;
        if (!phase_reg) parse_seen_next = 1'b0;
        if (seq_req_ready) state_next = ST_RL_RUN;
      end

      ST_RL_RUN: begin
        if (parse_done) result_next = parse_result;
        if (timeout_seen_reg) begin
          parse_abort = 1'b1;
          result_next = RESULT_TIMEOUT;
          state_next  = ST_RL_TIMEOUT;
        end else if (!phase_reg && seq_seen_reg) begin
          phase_next = 1'b1;
          state_next = ST_RL_REQ;
        end else if (parse_seen_reg && seq_seen_reg) begin
          state_next = (result_reg == RESULT_GOOD) ? ST_IDLE : ST_RL_RETRY;
          if (result_reg == RESULT_GOOD) begin
            reload_done_next    = 1'b1;
            reload_ok_next      = 1'b1;
            reload_pending_next = 1'b0;
          end
        end else if (parse_seen_reg && result_reg != RESULT_GOOD && !abort_sent_reg) begin
          seq_abort       = 1'b1;
          abort_sent_next = 1'b1;
        end
      end

      ST_RL_TIMEOUT: begin
        if (log_free) begin
          log_valid_next = 1'b1;
          log_data_next  = entry_timeout;
          state_next     = ST_RL_RETRY;
        end
      end

      ST_RL_RETRY: begin
        if (!attempt_reg) begin
          attempt_next = 1'b1;
          state_next   = ST_RL_START;
        end else begin
          state_next = ST_RL_BAD;
        end
      end

      ST_RL_BAD: begin
        if (log_free) begin
          log_valid_next = 1'b1;
          log_data_next  = entry_bad;
          state_next     = ST_RL_FAIL;
        end
      end

      ST_RL_FAIL: begin
        rec_valid_next      = 1'b1;
        rec_bank_next       = region_bank_reg;
        rec_source_next     = region_source;
        rec_version_next    = region_version;
        rec_intact_next     = region_intact;
        rec_bad_next        = 1'b1;
        reload_done_next    = 1'b1;
        reload_ok_next      = 1'b0;
        reload_pending_next = 1'b0;
        if (!staged_waiting) stage_b_pending_next = 1'b1;
        state_next = ST_IDLE;
      end

      ST_RESTART: begin
        if (!cfg_wr_valid) begin
          restart_next = 1'b1;
          state_next   = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_RESTART;
      end
    endcase

    // ---- Recovery -----------------------------------------------------------------

    // An illegal state anywhere stops the sequence; pending work starts again from idle.
    if (sub_recover || (state_reg > ST_RESTART)) begin
      activate_next = 1'b0;
      state_next    = ST_RESTART;
      log_drop_next = !log_free && !m_log_ready;
      if (!log_drop_next) begin
        log_valid_next = 1'b1;
        log_data_next  = entry_recover;
      end
    end
  end

  // ---- Registers --------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg           <= ST_IDLE;
      job_reg             <= JOB_BOOT;
      target_reg          <= 1'b0;
      region_reg          <= 5'd0;
      region_bank_reg     <= 1'b0;
      source_reg          <= `BRN_SOURCE_NONE;
      b_only_reg          <= 1'b0;
      attempt_reg         <= 1'b0;
      phase_reg           <= 1'b0;
      result_reg          <= RESULT_NONE;
      parse_seen_reg      <= 1'b0;
      seq_seen_reg        <= 1'b0;
      timeout_seen_reg    <= 1'b0;
      abort_sent_reg      <= 1'b0;
      boot_done_reg       <= 1'b0;
      safe_reg            <= 1'b0;
      result_a_reg        <= RESULT_NONE;
      result_b_reg        <= RESULT_NONE;
      boot_pulse_reg      <= 1'b0;
      reboot_pending_reg  <= 1'b0;
      stage_b_pending_reg <= 1'b0;
      reload_pending_reg  <= 1'b0;
      reload_done_reg     <= 1'b0;
      reload_ok_reg       <= 1'b0;
      activate_reg        <= 1'b0;
      activate_safe_reg   <= 1'b0;
      rec_valid_reg       <= 1'b0;
      rec_bank_reg        <= 1'b0;
      rec_source_reg      <= `BRN_SOURCE_NONE;
      rec_version_reg     <= {`BRN_VERSION_W{1'b0}};
      rec_intact_reg      <= 1'b0;
      rec_bad_reg         <= 1'b0;
      swap_set_reg        <= 1'b0;
      swap_clear_reg      <= 1'b0;
      log_valid_reg       <= 1'b0;
      log_data_reg        <= {`BRN_LOG_W_ENTRY{1'b0}};
      log_drop_reg        <= 1'b0;
      restart_reg         <= 1'b0;
    end else begin
      state_reg           <= state_next;
      job_reg             <= job_next;
      target_reg          <= target_next;
      region_reg          <= region_next;
      region_bank_reg     <= region_bank_next;
      source_reg          <= source_next;
      b_only_reg          <= b_only_next;
      attempt_reg         <= attempt_next;
      phase_reg           <= phase_next;
      result_reg          <= result_next;
      parse_seen_reg      <= parse_seen_next;
      seq_seen_reg        <= seq_seen_next;
      timeout_seen_reg    <= timeout_seen_next;
      abort_sent_reg      <= abort_sent_next;
      boot_done_reg       <= boot_done_next;
      safe_reg            <= safe_next;
      result_a_reg        <= result_a_next;
      result_b_reg        <= result_b_next;
      boot_pulse_reg      <= boot_pulse_next;
      reboot_pending_reg  <= reboot_pending_next;
      stage_b_pending_reg <= stage_b_pending_next;
      reload_pending_reg  <= reload_pending_next;
      reload_done_reg     <= reload_done_next;
      reload_ok_reg       <= reload_ok_next;
      activate_reg        <= activate_next;
      activate_safe_reg   <= activate_safe_next;
      rec_valid_reg       <= rec_valid_next;
      rec_bank_reg        <= rec_bank_next;
      rec_source_reg      <= rec_source_next;
      rec_version_reg     <= rec_version_next;
      rec_intact_reg      <= rec_intact_next;
      rec_bad_reg         <= rec_bad_next;
      swap_set_reg        <= swap_set_next;
      swap_clear_reg      <= swap_clear_next;
      log_valid_reg       <= log_valid_next;
      log_data_reg        <= log_data_next;
      log_drop_reg        <= log_drop_next;
      restart_reg         <= restart_next;
    end
  end

  // ---- Outputs ----------------------------------------------------------------

  wire jobs_pending = reboot_pending_reg || stage_b_pending_reg || reload_pending_reg;

  // The wait for a release needs no clock, because only a close, a boundary or a
  // reload request ends it and each of them wakes the gate.
  wire release_wait = (state_reg == ST_RELEASE) && !shadow_released && !reload_pending_reg;

  assign cfg_busy = (state_reg != ST_IDLE) || jobs_pending || !boot_done_reg;
  assign busy = (cfg_busy && !release_wait) || log_valid_reg || log_drop_reg || restart_reg ||
      rec_valid_reg || swap_set_reg || swap_clear_reg || boot_pulse_reg || reload_done_reg ||
      !parse_idle || !seq_idle || sub_recover;
  assign rec_wr_valid = rec_valid_reg;
  assign rec_wr_bank = rec_bank_reg;
  assign rec_wr_source = rec_source_reg;
  assign rec_wr_version = rec_version_reg;
  assign rec_wr_intact = rec_intact_reg;
  assign rec_wr_bad = rec_bad_reg;
  assign activate_valid = activate_reg;
  assign activate_bank = target_reg;
  assign activate_safe = activate_safe_reg;
  assign swap_set_valid = swap_set_reg;
  assign swap_clear_valid = swap_clear_reg;
  assign boot_status = {boot_done_reg, safe_reg, 1'b0, result_b_reg, 1'b0, result_a_reg};
  assign boot_done_pulse = boot_pulse_reg;
  assign reload_req_ready = reload_accept_state && boot_done_reg && !reload_pending_reg;
  assign reload_done_valid = reload_done_reg;
  assign reload_done_ok = reload_ok_reg;
  assign m_log_valid = log_valid_reg;
  assign m_log_data = log_data_reg;
  assign log_drop_pulse = log_drop_reg;

endmodule
