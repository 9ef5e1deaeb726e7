// ============================================================================
// brn_cfg_jobs.v : boot and stage sequences, job order
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_cfg_jobs (
    input  wire                        clk,
    input  wire                        clk_free,
    input  wire                        tick_en,
    input  wire                        rst_n,
    input  wire                        init_done,
    output wire                        jobs_busy,
    output wire                        jobs_cfg_busy,
    input  wire                        cur_bank,
    // Sequencer
    output wire                        seq_req_valid,
    output wire [                23:0] seq_req_addr,
    output wire [                16:0] seq_req_count,
    output wire                        seq_abort,
    input  wire                        seq_done,
    input  wire                        seq_timeout,
    input  wire                        seq_idle,
    input  wire                        seq_writing,
    input  wire                        engine_selected,
    input  wire                        inside_byte,
    input  wire                        sclk_low_next,
    output wire                        restart_wait,
    output wire                        restart_fill,
    // Parser
    output wire                        parse_start,
    output wire [                 1:0] parse_mode,
    output wire                        parse_abort,
    input  wire                        parse_done,
    input  wire [                 2:0] parse_result,
    input  wire [  `BRN_VERSION_W-1:0] parse_version,
    input  wire                        parse_idle,
    input  wire                        cfg_wr_valid,
    output wire                        target,
    // Bank records
    input  wire                        shadow_released,
    output wire                        stage_loading,
    output wire                        rec_wr_valid,
    output wire                        rec_wr_bank,
    output wire [   `BRN_SOURCE_W-1:0] rec_wr_source,
    output wire [  `BRN_VERSION_W-1:0] rec_wr_version,
    output wire                        rec_wr_intact,
    output wire                        swap_set_valid,
    output wire                        swap_clear_valid,
    // Activation and status
    output wire                        activate_valid,
    input  wire                        activate_ready,
    output wire                        activate_safe,
    input  wire                        reboot_req,
    output wire [                 9:0] boot_status,
    output wire                        boot_done_pulse,
    // Region reload
    input  wire                        reload_req_valid,
    output wire                        reload_req_ready,
    input  wire                        reload_pending,
    output reg                         reload_start,
    input  wire                        reload_finished,
    input  wire                        reload_stage_b,
    // Upload commands
    input  wire                        stage_cmd,
    output wire                        stage_cmd_done,
    output wire [                 2:0] stage_cmd_result,
    input  wire                        upload_waiting,
    input  wire                        upload_running,
    output wire                        upload_grant,
    // Recovery
    input  wire                        sub_recover,
    output wire                        restart,
    // Event log
    output wire                        m_log_valid,
    input  wire                        m_log_ready,
    output wire [`BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                        log_drop_pulse
);

  // ---- Codes ------------------------------------------------------------------

  localparam [2:0] RESULT_NONE = 3'd0;
  localparam [2:0] RESULT_GOOD = 3'd1;

  localparam [1:0] JOB_BOOT = 2'd0;
  localparam [1:0] JOB_STAGE = 2'd1;
  localparam [1:0] JOB_RELOAD = 2'd2;

  localparam [23:0] LOG_UNIT = `BRN_LOG_SRC_CFG;

  // ---- States -----------------------------------------------------------------

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_CLEAR = 4'd1;
  localparam [STATE_W-1:0] ST_RELEASE = 4'd2;
  localparam [STATE_W-1:0] ST_LOAD = 4'd3;
  localparam [STATE_W-1:0] ST_LOAD_RUN = 4'd4;
  localparam [STATE_W-1:0] ST_LOAD_TIMEOUT = 4'd5;
  localparam [STATE_W-1:0] ST_LOAD_BAD = 4'd6;
  localparam [STATE_W-1:0] ST_LOAD_GOOD = 4'd7;
  localparam [STATE_W-1:0] ST_SAFE = 4'd8;
  localparam [STATE_W-1:0] ST_SAFE_RUN = 4'd9;
  localparam [STATE_W-1:0] ST_SAFE_LOG = 4'd10;
  localparam [STATE_W-1:0] ST_ACTIVATE = 4'd11;
  localparam [STATE_W-1:0] ST_FINISH = 4'd12;
  localparam [STATE_W-1:0] ST_RELOAD = 4'd13;
  localparam [STATE_W-1:0] ST_RESTART = 4'd14;

  wire [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;

  // ---- Long-lived state ---------------------------------------------------------

  // Queued work and boot results outlive every sequence. Like every triplicated
  // register of the engine, their copies are repaired on the free-running clock and
  // written only in gated ticks.
  localparam PERSIST_W = 12;

  wire [PERSIST_W-1:0] persist_q;
  wire [PERSIST_W-1:0] persist_next;

  wire boot_done_reg;
  reg boot_done_next;
  wire safe_reg;
  reg safe_next;
  wire [2:0] result_a_reg;
  reg [2:0] result_a_next;
  wire [2:0] result_b_reg;
  reg [2:0] result_b_next;
  wire reboot_pending_reg;
  reg reboot_pending_next;
  wire reboot_again_reg;
  reg reboot_again_next;
  wire stage_b_pending_reg;
  reg stage_b_pending_next;
  wire stage_a_pending_reg;
  reg stage_a_pending_next;

  assign {boot_done_reg, safe_reg, result_a_reg, result_b_reg, reboot_pending_reg,
          reboot_again_reg, stage_b_pending_reg, stage_a_pending_reg} = persist_q;
  assign persist_next = {
    boot_done_next,
    safe_next,
    result_a_next,
    result_b_next,
    reboot_pending_next,
    reboot_again_next,
    stage_b_pending_next,
    stage_a_pending_next
  };

  brn_tmr_reg #(
      .WIDTH      (PERSIST_W),
      .RESET_VALUE({PERSIST_W{1'b0}})
  ) u_persist (
      .clk     (clk_free),
      .rst_n   (rst_n),
      .we      (tick_en),
      .wdata   (persist_next),
      .q       (persist_q),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(ST_IDLE)
  ) u_state (
      .clk     (clk_free),
      .rst_n   (rst_n),
      .we      (tick_en),
      .wdata   (state_next),
      .q       (state_reg),
      .mismatch()
  );

  // ---- Control registers ------------------------------------------------------

  reg  [                 1:0] job_reg;
  reg  [                 1:0] job_next;
  reg                         target_reg;
  reg                         target_next;
  reg  [   `BRN_SOURCE_W-1:0] source_reg;
  reg  [   `BRN_SOURCE_W-1:0] source_next;
  reg                         b_only_reg;
  reg                         b_only_next;
  reg                         a_only_reg;
  reg                         a_only_next;
  reg                         boot_pulse_reg;
  reg                         boot_pulse_next;
  reg                         stage_done_reg;
  reg                         stage_done_next;

  reg                         activate_reg;
  reg                         activate_next;
  reg                         activate_safe_reg;
  reg                         activate_safe_next;

  reg                         rec_valid_reg;
  reg                         rec_valid_next;
  reg  [   `BRN_SOURCE_W-1:0] rec_source_reg;
  reg  [   `BRN_SOURCE_W-1:0] rec_source_next;
  reg  [  `BRN_VERSION_W-1:0] rec_version_reg;
  reg  [  `BRN_VERSION_W-1:0] rec_version_next;
  reg                         rec_intact_reg;
  reg                         rec_intact_next;
  reg                         swap_set_reg;
  reg                         swap_set_next;
  reg                         swap_clear_reg;
  reg                         swap_clear_next;

  reg                         log_valid_reg;
  reg                         log_valid_next;
  reg  [`BRN_LOG_W_ENTRY-1:0] log_data_reg;
  reg  [`BRN_LOG_W_ENTRY-1:0] log_data_next;
  reg                         log_drop_reg;
  reg                         log_drop_next;
  reg                         restart_reg;
  reg                         restart_next;
  reg                         write_pins_reg;

  // ---- Image read -------------------------------------------------------------

  reg                         load_start;
  reg                         safe_start;
  wire                        load_finished;
  wire                        load_timed_out;
  wire                        safe_written;
  wire [                 2:0] load_result;

  brn_cfg_load u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (load_start),
      .start_safe   (safe_start),
      .source       (source_reg),
      .running      (state_reg == ST_LOAD_RUN),
      .seq_req_valid(seq_req_valid),
      .seq_req_addr (seq_req_addr),
      .seq_req_count(seq_req_count),
      .seq_abort    (seq_abort),
      .seq_done     (seq_done),
      .seq_timeout  (seq_timeout),
      .parse_start  (parse_start),
      .parse_mode   (parse_mode),
      .parse_abort  (parse_abort),
      .parse_done   (parse_done),
      .parse_result (parse_result),
      .parsed       (safe_written),
      .finished     (load_finished),
      .timed_out    (load_timed_out),
      .result       (load_result)
  );

  wire log_free = !log_valid_reg;
  wire reload_accept_state = (state_reg == ST_IDLE) || (state_reg == ST_RELEASE);
  wire run_idle = seq_idle && parse_idle && !restart_reg;
  wire shadow = !cur_bank;

  // A restart waits for SCLK to stay low, and inside a 02h or 20h command also for
  // the byte engine to be inside a byte, so that the part discards the command. The
  // command is remembered until chip select rises, because a failed sequencer drops
  // its own flag, and filler bytes keep the byte engine moving meanwhile.
  wire write_pins = engine_selected && (write_pins_reg || seq_writing);
  wire restart_ready = !cfg_wr_valid && sclk_low_next && (!write_pins || inside_byte);

  // ---- Log entries ------------------------------------------------------------

  wire [`BRN_LOG_W_ENTRY-1:0] entry_good = {`BRN_EV_BOOT_GOOD, parse_version, 6'd0, source_reg};
  wire [`BRN_LOG_W_ENTRY-1:0] entry_bad = {`BRN_EV_IMAGE_BAD, 19'd0, load_result, source_reg};
  wire [`BRN_LOG_W_ENTRY-1:0] entry_timeout = {`BRN_EV_FLASH_TIMEOUT, 24'd0};
  wire [`BRN_LOG_W_ENTRY-1:0] entry_safe = {`BRN_EV_SAFE_MODE, 24'd0};
  wire [`BRN_LOG_W_ENTRY-1:0] entry_recover = {`BRN_EV_FSM_RECOVER, LOG_UNIT};

  // ---- Next state -------------------------------------------------------------

  // A REBOOT that arrives while a REBOOT stage runs is served after it, so it is kept
  // apart from the pending flag that the stage clears when it finishes.
  wire reboot_running = (state_reg != ST_IDLE) && (job_reg == JOB_STAGE) && !a_only_reg &&
      !b_only_reg;

  always @* begin
    state_next           = state_reg;
    job_next             = job_reg;
    target_next          = target_reg;
    source_next          = source_reg;
    b_only_next          = b_only_reg;
    a_only_next          = a_only_reg;
    boot_done_next       = boot_done_reg;
    safe_next            = safe_reg;
    result_a_next        = result_a_reg;
    result_b_next        = result_b_reg;
    boot_pulse_next      = 1'b0;
    reboot_pending_next  = reboot_pending_reg || reboot_req;
    reboot_again_next    = reboot_again_reg || (reboot_req && reboot_running);
    stage_b_pending_next = stage_b_pending_reg;
    stage_a_pending_next = stage_a_pending_reg || stage_cmd;
    stage_done_next      = 1'b0;
    reload_start         = 1'b0;
    activate_next        = activate_reg;
    activate_safe_next   = activate_safe_reg;
    rec_valid_next       = 1'b0;
    rec_source_next      = rec_source_reg;
    rec_version_next     = rec_version_reg;
    rec_intact_next      = rec_intact_reg;
    swap_set_next        = 1'b0;
    swap_clear_next      = 1'b0;
    log_valid_next       = log_valid_reg && !m_log_ready;
    log_data_next        = log_data_reg;
    log_drop_next        = 1'b0;
    restart_next         = 1'b0;
    load_start           = 1'b0;
    safe_start           = 1'b0;

    if (reload_stage_b) stage_b_pending_next = 1'b1;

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
        end else if (reload_pending && !restart_reg) begin
          job_next     = JOB_RELOAD;
          reload_start = 1'b1;
          state_next   = ST_RELOAD;
        end else if (!upload_waiting && !upload_running && !restart_reg &&
                     (stage_a_pending_reg || stage_b_pending_reg || reboot_pending_reg)) begin
          job_next = JOB_STAGE;
          a_only_next = stage_a_pending_reg;
          b_only_next = !stage_a_pending_reg && !reboot_pending_reg;
          source_next = (stage_a_pending_reg || reboot_pending_reg) ? `BRN_SOURCE_A : `BRN_SOURCE_B;
          result_a_next = RESULT_NONE;
          result_b_next = RESULT_NONE;
          state_next = ST_CLEAR;
        end
      end

      // ---- Staging into the shadow bank ----------------------------------------

      ST_CLEAR: begin
        swap_clear_next = 1'b1;
        state_next      = ST_RELEASE;
      end

      ST_RELEASE: begin
        if (reload_pending) begin
          state_next = ST_IDLE;
        end else if (shadow_released && !reload_req_valid) begin
          target_next = shadow;
          state_next  = ST_LOAD;
        end
      end

      // ---- Image load -----------------------------------------------------------

      ST_LOAD: begin
        if (run_idle) begin
          rec_valid_next   = 1'b1;
          rec_source_next  = `BRN_SOURCE_NONE;
          rec_version_next = {`BRN_VERSION_W{1'b0}};
          rec_intact_next  = 1'b0;
          load_start       = 1'b1;
          state_next       = ST_LOAD_RUN;
        end
      end

      ST_LOAD_RUN: begin
        if (load_timed_out) state_next = ST_LOAD_TIMEOUT;
        else if (load_finished)
          state_next = (load_result == RESULT_GOOD) ? ST_LOAD_GOOD : ST_LOAD_BAD;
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
          if (source_reg == `BRN_SOURCE_A) result_a_next = load_result;
          else result_b_next = load_result;
          if (source_reg == `BRN_SOURCE_A && !a_only_reg) begin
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
          rec_source_next  = source_reg;
          rec_version_next = parse_version;
          rec_intact_next  = 1'b1;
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
          safe_start = 1'b1;
          state_next = ST_SAFE_RUN;
        end
      end

      ST_SAFE_RUN: begin
        if (safe_written) state_next = ST_SAFE_LOG;
      end

      ST_SAFE_LOG: begin
        if (log_free) begin
          log_valid_next     = 1'b1;
          log_data_next      = entry_safe;
          rec_valid_next     = 1'b1;
          rec_source_next    = `BRN_SOURCE_SAFE;
          rec_version_next   = {`BRN_VERSION_W{1'b0}};
          rec_intact_next    = 1'b0;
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
        if (job_reg == JOB_STAGE && a_only_reg) stage_a_pending_next = 1'b0;
        if (job_reg == JOB_STAGE && !b_only_reg && !a_only_reg) begin
          reboot_pending_next = reboot_again_reg || reboot_req;
          reboot_again_next   = 1'b0;
        end
        stage_done_next = (job_reg == JOB_STAGE) && a_only_reg;
        b_only_next     = 1'b0;
        a_only_next     = 1'b0;
        state_next      = ST_IDLE;
      end

      // ---- Region reload ----------------------------------------------------------

      ST_RELOAD: begin
        if (reload_finished) state_next = ST_IDLE;
      end

      ST_RESTART: begin
        if (restart_ready) begin
          restart_next = 1'b1;
          state_next   = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_RESTART;
      end
    endcase

    // ---- Recovery -----------------------------------------------------------------

    // An illegal state anywhere stops the sequence, and pending work starts again from idle.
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
      job_reg           <= JOB_BOOT;
      target_reg        <= 1'b0;
      source_reg        <= `BRN_SOURCE_NONE;
      b_only_reg        <= 1'b0;
      a_only_reg        <= 1'b0;
      boot_pulse_reg    <= 1'b0;
      stage_done_reg    <= 1'b0;
      activate_reg      <= 1'b0;
      activate_safe_reg <= 1'b0;
      rec_valid_reg     <= 1'b0;
      rec_source_reg    <= `BRN_SOURCE_NONE;
      rec_version_reg   <= {`BRN_VERSION_W{1'b0}};
      rec_intact_reg    <= 1'b0;
      swap_set_reg      <= 1'b0;
      swap_clear_reg    <= 1'b0;
      log_valid_reg     <= 1'b0;
      log_data_reg      <= {`BRN_LOG_W_ENTRY{1'b0}};
      log_drop_reg      <= 1'b0;
      restart_reg       <= 1'b0;
      write_pins_reg    <= 1'b0;
    end else begin
      job_reg           <= job_next;
      target_reg        <= target_next;
      source_reg        <= source_next;
      b_only_reg        <= b_only_next;
      a_only_reg        <= a_only_next;
      boot_pulse_reg    <= boot_pulse_next;
      stage_done_reg    <= stage_done_next;
      activate_reg      <= activate_next;
      activate_safe_reg <= activate_safe_next;
      rec_valid_reg     <= rec_valid_next;
      rec_source_reg    <= rec_source_next;
      rec_version_reg   <= rec_version_next;
      rec_intact_reg    <= rec_intact_next;
      swap_set_reg      <= swap_set_next;
      swap_clear_reg    <= swap_clear_next;
      log_valid_reg     <= log_valid_next;
      log_data_reg      <= log_data_next;
      log_drop_reg      <= log_drop_next;
      restart_reg       <= restart_next;
      write_pins_reg    <= write_pins;
    end
  end

  // ---- Outputs ----------------------------------------------------------------

  wire jobs_pending = reboot_pending_reg || stage_b_pending_reg || stage_a_pending_reg ||
      reload_pending;

  // The wait for a release needs no clock, because only a close, a boundary or a
  // reload request ends it and each of them wakes the gate. The flag is registered on
  // the free-running clock, so that no path runs from the bank in force to the clock
  // request, and the stage goes on one tick after its release.
  wire release_wait = (state_reg == ST_RELEASE) && !shadow_released && !reload_pending;
  reg release_wait_reg;

  always @(posedge clk_free) begin
    if (!rst_n) release_wait_reg <= 1'b0;
    else release_wait_reg <= release_wait;
  end

  assign jobs_cfg_busy = (state_reg != ST_IDLE) || jobs_pending || !boot_done_reg;
  assign jobs_busy = (jobs_cfg_busy && !release_wait_reg) || log_valid_reg || log_drop_reg ||
      restart_reg || rec_valid_reg || swap_set_reg || swap_clear_reg || boot_pulse_reg ||
      stage_done_reg || !parse_idle || !seq_idle || sub_recover;
  assign target = target_reg;
  assign stage_loading = (job_reg == JOB_STAGE) && (state_reg >= ST_LOAD) && (state_reg <= ST_LOAD_GOOD);
  assign rec_wr_valid = rec_valid_reg;
  assign rec_wr_bank = target_reg;
  assign rec_wr_source = rec_source_reg;
  assign rec_wr_version = rec_version_reg;
  assign rec_wr_intact = rec_intact_reg;
  assign activate_valid = activate_reg;
  assign activate_safe = activate_safe_reg;
  assign swap_set_valid = swap_set_reg;
  assign swap_clear_valid = swap_clear_reg;
  assign boot_status = {boot_done_reg, safe_reg, 1'b0, result_b_reg, 1'b0, result_a_reg};
  assign boot_done_pulse = boot_pulse_reg;
  assign stage_cmd_done = stage_done_reg;
  assign stage_cmd_result = result_a_reg;
  // An accepted upload command is granted the tick after it, so a request must not be
  // taken beside that grant.
  assign reload_req_ready = reload_accept_state && boot_done_reg && !reload_pending &&
      !upload_running && !upload_waiting;
  assign upload_grant = (state_reg == ST_IDLE) && boot_done_reg && !reload_pending && !restart_reg;
  assign restart = restart_reg;
  assign restart_wait = (state_reg == ST_RESTART);
  assign restart_fill = restart_wait && write_pins;
  assign m_log_valid = log_valid_reg;
  assign m_log_data = log_data_reg;
  assign log_drop_pulse = log_drop_reg;

endmodule
