// ============================================================================
// brn_cfg_upload.v : page buffer and upload commands
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_cfg_upload (
    input  wire                         clk,
    input  wire                         clk_free,
    input  wire                         tick_en,
    input  wire                         rst_n,
    output wire                         upload_gate_busy,
    input  wire                         engine_busy,
    // Commands from the register file
    input  wire                         upl_cmd_valid,
    input  wire [                  7:0] upl_cmd_op,
    input  wire [                 15:0] upl_cmd_value,
    output wire                         upl_cmd_accept,
    // Page buffer accesses from the register file
    input  wire                         pb_req_valid,
    output wire                         pb_req_ready,
    input  wire                         pb_req_we,
    input  wire [   `BRN_PB_ADDR_W-1:0] pb_req_addr,
    input  wire [                 31:0] pb_req_wdata,
    output wire                         pb_rsp_valid,
    output wire [                 31:0] pb_rsp_data,
    // Scrub client
    input  wire                         s_scrub_valid,
    output wire                         s_scrub_ready,
    input  wire [`BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                         scrub_rsp_valid,
    output wire                         scrub_rsp_corrected,
    output wire                         scrub_rsp_uncorrectable,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    // Register values
    output wire [`BRN_UPL_STATUS_W-1:0] upload_status,
    output wire [                 31:0] flash_crc,
    output wire                         upload_busy,
    output wire                         upload_done_pulse,
    // Jobs
    output wire                         stage_cmd,
    input  wire                         stage_cmd_done,
    input  wire [                  2:0] stage_cmd_result,
    input  wire                         grant,
    output wire                         waiting,
    output wire                         running,
    input  wire                         restart,
    output wire                         recover,
    // Bank records
    input  wire [  2*`BRN_RECORD_W-1:0] records,
    output wire                         rec_wr_valid,
    output wire                         rec_wr_bank,
    output wire [    `BRN_SOURCE_W-1:0] rec_wr_source,
    output wire [   `BRN_VERSION_W-1:0] rec_wr_version,
    output wire                         rec_wr_bad,
    // Sequencer
    output wire                         seq_req_valid,
    input  wire                         seq_req_ready,
    output wire [                  1:0] seq_req_op,
    output wire [                 23:0] seq_req_addr,
    output wire [                 16:0] seq_req_count,
    input  wire                         seq_done,
    input  wire                         seq_timeout,
    input  wire                         s_data_valid,
    output wire                         s_data_ready,
    input  wire [                  7:0] s_data,
    output wire                         m_tx_valid,
    input  wire                         m_tx_ready,
    output wire [                  7:0] m_tx_data,
    // Event log
    output wire                         m_log_valid,
    input  wire                         m_log_ready,
    output wire [ `BRN_LOG_W_ENTRY-1:0] m_log_data
);

  // ---- Codes ------------------------------------------------------------------

  localparam [1:0] OP_READ = 2'd0;
  localparam [1:0] OP_ERASE = 2'd1;
  localparam [1:0] OP_PROGRAM = 2'd2;

  localparam [6:0] PB_WORDS = `BRN_PB_WORDS;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_INTACT = 3'd1;
  localparam [STATE_W-1:0] ST_CHECK = 3'd2;
  localparam [STATE_W-1:0] ST_SEQ = 3'd3;
  localparam [STATE_W-1:0] ST_RUN = 3'd4;
  localparam [STATE_W-1:0] ST_LOG = 3'd5;

  // ---- Command decode -----------------------------------------------------------

  wire       crc_past_end;
  wire [7:0] unused_crc_last_page;

  assign {crc_past_end, unused_crc_last_page} = {1'b0, upl_cmd_value[7:0]} +
      {1'b0, upl_cmd_value[15:8]};

  reg       value_ok;
  reg [2:0] command_code;

  always @* begin
    case (upl_cmd_op)
      `BRN_OP_ERASE: begin
        command_code = `BRN_UPL_CMD_ERASE;
        value_ok     = (upl_cmd_value < `BRN_SECTORS_A);
      end
      `BRN_OP_PROGRAM: begin
        command_code = `BRN_UPL_CMD_PROGRAM;
        value_ok     = (upl_cmd_value < `BRN_PAGES_A);
      end
      `BRN_OP_STAGE: begin
        command_code = `BRN_UPL_CMD_STAGE;
        value_ok     = (upl_cmd_value == 16'd0);
      end
      `BRN_OP_FLASH_CRC: begin
        command_code = `BRN_UPL_CMD_CRC;
        value_ok     = !crc_past_end;
      end
      default: begin
        command_code = `BRN_UPL_CMD_NONE;
        value_ok     = 1'b0;
      end
    endcase
  end

  assign upl_cmd_accept = !engine_busy && value_ok;

  wire accept = upl_cmd_valid && upl_cmd_accept;

  assign stage_cmd = accept && (command_code == `BRN_UPL_CMD_STAGE);

  // ---- Long-lived registers -----------------------------------------------------

  // Status, result and the waiting command outlive the gated clock, so they are
  // repaired on the free-running clock and written only in gated ticks.
  localparam KEEP_W = 3 + 1 + 3 + 16 + 32 + 1;

  wire [KEEP_W-1:0] keep_q;
  wire [       2:0] command_reg;
  reg  [       2:0] command_next;
  wire              busy_reg;
  reg               busy_next;
  wire [       2:0] result_reg;
  reg  [       2:0] result_next;
  wire [      15:0] value_reg;
  reg  [      15:0] value_next;
  wire [      31:0] flash_crc_reg;
  reg  [      31:0] flash_crc_next;
  wire              waiting_reg;
  reg               waiting_next;

  assign {command_reg, busy_reg, result_reg, value_reg, flash_crc_reg, waiting_reg} = keep_q;

  brn_tmr_reg #(
      .WIDTH      (KEEP_W),
      .RESET_VALUE({KEEP_W{1'b0}})
  ) u_keep (
      .clk     (clk_free),
      .rst_n   (rst_n),
      .we      (tick_en),
      .wdata   ({command_next, busy_next, result_next, value_next, flash_crc_next, waiting_next}),
      .q       (keep_q),
      .mismatch()
  );

  wire [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;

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

  // ---- Page buffer --------------------------------------------------------------

  wire pb_init_done;
  reg engine_read;
  reg [`BRN_PB_ADDR_W-1:0] engine_addr;
  wire ram_valid;
  wire unused_ram_ready;
  wire [`BRN_PB_ADDR_W-1:0] ram_addr;
  wire ram_rsp_valid;
  wire [31:0] ram_rsp_data;
  wire ram_corrected;
  wire ram_uncorrectable;
  wire unused_scrub_waiting;
  // Buffer accesses come at most one per SPI byte, so the scrub never waits long
  wire unused_scrub_urgent;
  wire unused_cs_active;
  wire [`BRN_PB_ADDR_W-1:0] unused_scrub_rsp_addr;
  wire unused_scrub_addr = ^s_scrub_addr[`BRN_SCRUB_ADDR_W-1:`BRN_PB_ADDR_W];

  // The system unit refuses page-buffer writes while a PROGRAM runs, so the page
  // programmed is the buffer at acceptance. Reads wait at most one tick behind an
  // engine read.
  wire reg_fire = pb_req_valid && pb_req_ready;

  assign pb_req_ready = pb_init_done && !engine_read;
  assign ram_valid    = engine_read || reg_fire;
  assign ram_addr     = engine_read ? engine_addr : pb_req_addr;

  brn_ecc_ram_1p #(
      .DATA_W  (32),
      .DEPTH   (`BRN_PB_WORDS),
      .ADDR_W  (`BRN_PB_ADDR_W),
      .SCRUB_EN(1)
  ) u_buffer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (pb_init_done),
      .s_req_valid            (ram_valid),
      .s_req_ready            (unused_ram_ready),
      .s_req_we               (!engine_read && pb_req_we),
      .s_req_addr             (ram_addr),
      .s_req_wdata            (pb_req_wdata),
      .rsp_valid              (ram_rsp_valid),
      .rsp_data               (ram_rsp_data),
      .rsp_corrected          (ram_corrected),
      .rsp_uncorrectable      (ram_uncorrectable),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (s_scrub_ready),
      .s_scrub_addr           (s_scrub_addr[`BRN_PB_ADDR_W-1:0]),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_addr         (unused_scrub_rsp_addr),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .scrub_waiting          (unused_scrub_waiting),
      .scrub_urgent           (unused_scrub_urgent),
      .cs_active              (unused_cs_active)
  );

  // Owner of each read on its way through the two decode stages
  reg  [1:0] reg_read_reg;
  reg  [1:0] engine_read_reg;
  reg  [2:0] scrub_stage_reg;
  reg        writeback_reg;

  wire       engine_rsp = ram_rsp_valid && engine_read_reg[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_read_reg    <= 2'd0;
      engine_read_reg <= 2'd0;
      scrub_stage_reg <= 3'd0;
      writeback_reg   <= 1'b0;
    end else begin
      reg_read_reg    <= {reg_read_reg[0], reg_fire && !pb_req_we};
      engine_read_reg <= {engine_read_reg[0], engine_read};
      scrub_stage_reg <= {scrub_stage_reg[1:0], s_scrub_valid && s_scrub_ready};
      if (scrub_rsp_corrected) writeback_reg <= 1'b1;
      else if (!ram_valid) writeback_reg <= 1'b0;
    end
  end

  assign pb_rsp_valid = ram_rsp_valid && reg_read_reg[1];
  assign pb_rsp_data = ram_rsp_data;
  assign fn_corrected = {{(`BRN_ERR_COUNT_W - 1) {1'b0}}, ram_corrected};
  assign fn_uncorrectable = {{(`BRN_ERR_COUNT_W - 1) {1'b0}}, ram_uncorrectable};

  // ---- Sequencer control --------------------------------------------------------

  wire                        bank_index_reg;
  reg                         bank_index_next;
  wire [                 6:0] read_addr_reg;
  reg  [                 6:0] read_addr_next;
  wire [                 6:0] answers_reg;
  reg  [                 6:0] answers_next;
  wire                        ue_seen_reg;
  reg                         ue_seen_next;
  wire                        inflight_reg;
  reg                         inflight_next;
  reg  [                31:0] word_reg;
  reg  [                31:0] word_next;
  wire                        word_valid_reg;
  reg                         word_valid_next;
  wire [                 1:0] lane_reg;
  reg  [                 1:0] lane_next;
  reg  [                31:0] spare_reg;
  reg  [                31:0] spare_next;
  wire                        spare_valid_reg;
  reg                         spare_valid_next;
  reg  [                31:0] crc_reg;
  reg  [                31:0] crc_next;
  wire [                 2:0] outcome_reg;
  reg  [                 2:0] outcome_next;
  reg                         done_pulse_reg;
  reg                         done_pulse_next;
  reg                         rec_valid_reg;
  reg                         rec_valid_next;
  reg                         rec_bank_reg;
  reg                         rec_bank_next;
  reg                         recover_reg;
  reg                         recover_next;
  reg                         log_valid_reg;
  reg                         log_valid_next;
  reg  [`BRN_LOG_W_ENTRY-1:0] log_data_reg;
  reg  [`BRN_LOG_W_ENTRY-1:0] log_data_next;

  wire [                31:0] crc_step;
  wire                        data_fire = s_data_valid && s_data_ready;
  wire                        tx_fire = m_tx_valid && m_tx_ready;
  wire                        lane_last = (lane_reg == 2'd3);

  brn_crc32 #(
      .DATA_W(8)
  ) u_crc (
      .crc_in (crc_reg),
      .data   (s_data),
      .crc_out(crc_step)
  );

  // Record of the bank being cleared, and whether it holds an intact copy of A
  wire [`BRN_SOURCE_W-1:0] record_source = records[bank_index_reg*`BRN_RECORD_W+:`BRN_SOURCE_W];
  wire record_intact = records[bank_index_reg*`BRN_RECORD_W+`BRN_RECORD_INTACT];
  wire from_a = (record_source == `BRN_SOURCE_A) && record_intact;

  wire is_program = (command_reg == `BRN_UPL_CMD_PROGRAM);
  wire is_erase = (command_reg == `BRN_UPL_CMD_ERASE);
  wire [`BRN_LOG_W_ENTRY-1:0] entry_done = {
    `BRN_EV_UPLOAD_DONE, 2'd0, command_reg, outcome_reg, value_reg
  };

  assign seq_req_valid = (state_reg == ST_SEQ);
  assign seq_req_op = is_erase ? OP_ERASE : is_program ? OP_PROGRAM : OP_READ;
  assign seq_req_addr = is_erase ? {8'd0, value_reg[3:0], 12'd0} : {8'd0, value_reg[7:0], 8'd0};
  assign seq_req_count = is_program ? 17'd256 :
      (command_reg == `BRN_UPL_CMD_CRC) ? {1'b0, value_reg[15:8], 8'd0} + 17'd256 : 17'd0;
  assign s_data_ready = (state_reg == ST_RUN) && (command_reg == `BRN_UPL_CMD_CRC);
  assign m_tx_valid = (state_reg == ST_RUN) && word_valid_reg;
  assign m_tx_data = word_reg[lane_reg*8+:8];

  // ---- Next state -------------------------------------------------------------

  always @* begin
    state_next       = state_reg;
    command_next     = command_reg;
    busy_next        = busy_reg;
    result_next      = result_reg;
    value_next       = value_reg;
    flash_crc_next   = flash_crc_reg;
    waiting_next     = waiting_reg;
    bank_index_next  = bank_index_reg;
    read_addr_next   = read_addr_reg;
    answers_next     = answers_reg;
    ue_seen_next     = ue_seen_reg;
    inflight_next    = inflight_reg;
    word_next        = word_reg;
    word_valid_next  = word_valid_reg;
    lane_next        = lane_reg;
    spare_next       = spare_reg;
    spare_valid_next = spare_valid_reg;
    crc_next         = crc_reg;
    outcome_next     = outcome_reg;
    done_pulse_next  = 1'b0;
    rec_valid_next   = 1'b0;
    rec_bank_next    = rec_bank_reg;
    recover_next     = 1'b0;
    log_valid_next   = log_valid_reg && !m_log_ready;
    log_data_next    = log_data_reg;
    engine_read      = 1'b0;
    engine_addr      = read_addr_reg[`BRN_PB_ADDR_W-1:0];

    // Accepted command
    if (accept) begin
      command_next = command_code;
      busy_next    = 1'b1;
      result_next  = `BRN_UPL_RESULT_RUNNING;
      value_next   = upl_cmd_value;
      waiting_next = !stage_cmd;
    end

    // A stage runs in the jobs, and its end closes the command.
    if (stage_cmd_done && busy_reg && command_reg == `BRN_UPL_CMD_STAGE) begin
      busy_next       = 1'b0;
      result_next     = stage_cmd_result;
      done_pulse_next = 1'b1;
    end

    case (state_reg)
      ST_IDLE: begin
        if (waiting_reg && grant) begin
          waiting_next    = 1'b0;
          bank_index_next = 1'b0;
          read_addr_next  = 7'd0;
          answers_next    = 7'd0;
          ue_seen_next    = 1'b0;
          state_next      = (is_erase || is_program) ? ST_INTACT : ST_SEQ;
        end
      end

      // Every bank sourced from A loses intact before the slot changes.
      ST_INTACT: begin
        rec_valid_next  = from_a;
        rec_bank_next   = bank_index_reg;
        bank_index_next = 1'b1;
        if (bank_index_reg) state_next = is_program ? ST_CHECK : ST_SEQ;
      end

      // Every other tick stays free, so a scrub request waits at most one tick.
      ST_CHECK: begin
        if (!read_addr_reg[6] && !engine_read_reg[0]) begin
          engine_read    = 1'b1;
          read_addr_next = read_addr_reg + 1'b1;
        end
        if (engine_rsp) begin
          answers_next = answers_reg + 1'b1;
          ue_seen_next = ue_seen_reg || ram_uncorrectable;
        end
        if (answers_reg == PB_WORDS) begin
          if (ue_seen_reg) outcome_next = `BRN_UPL_RESULT_PB_UE;
          state_next     = ue_seen_reg ? ST_LOG : ST_SEQ;
          read_addr_next = 7'd0;
        end
      end

      ST_SEQ: begin
        crc_next         = CRC_INIT;
        word_valid_next  = 1'b0;
        spare_valid_next = 1'b0;
        inflight_next    = 1'b0;
        lane_next        = 2'd0;
        if (seq_req_ready) state_next = ST_RUN;
      end

      ST_RUN: begin
        if (data_fire) crc_next = crc_step;

        // Page data: one word on the pins, one spare, one read on its way
        if (is_program) begin
          if (!read_addr_reg[6] && !inflight_reg && !spare_valid_reg) begin
            engine_read    = 1'b1;
            read_addr_next = read_addr_reg + 1'b1;
            inflight_next  = 1'b1;
          end
          if (engine_rsp) begin
            spare_next       = ram_rsp_data;
            spare_valid_next = 1'b1;
            inflight_next    = 1'b0;
          end
          if (tx_fire) begin
            lane_next = lane_reg + 1'b1;
            if (lane_last) word_valid_next = 1'b0;
          end
          if ((!word_valid_reg || (tx_fire && lane_last)) && spare_valid_reg) begin
            word_next        = spare_reg;
            word_valid_next  = 1'b1;
            lane_next        = 2'd0;
            spare_valid_next = engine_rsp;
          end
        end

        if (seq_done) begin
          outcome_next = seq_timeout ? `BRN_UPL_RESULT_TIMEOUT : `BRN_UPL_RESULT_GOOD;
          state_next   = ST_LOG;
        end
      end

      ST_LOG: begin
        if (!log_valid_reg) begin
          log_valid_next  = 1'b1;
          log_data_next   = entry_done;
          busy_next       = 1'b0;
          result_next     = outcome_reg;
          done_pulse_next = 1'b1;
          if (command_reg == `BRN_UPL_CMD_CRC && outcome_reg == `BRN_UPL_RESULT_GOOD) begin
            flash_crc_next = ~crc_reg;
          end
          state_next = ST_IDLE;
        end
      end

      default: begin
        recover_next = 1'b1;
        state_next   = ST_IDLE;
      end
    endcase

    // A restart of the engine ends an erase, program or CRC, run or waiting.
    if (restart && busy_reg && command_reg != `BRN_UPL_CMD_STAGE) begin
      busy_next       = 1'b0;
      waiting_next    = 1'b0;
      result_next     = `BRN_UPL_RESULT_ABORTED;
      done_pulse_next = 1'b1;
      state_next      = ST_IDLE;
    end
  end

  // ---- Registers --------------------------------------------------------------

  // A lost word count or read flag would leave the check pass or the page data waiting
  // for ever, with the bus commands and reloads held behind it, so the word stepping
  // is triplicated.
  localparam STEP_W = 1 + 7 + 7 + 1 + 1 + 1 + 2 + 1 + 3;
  localparam [STEP_W-1:0] STEP_RESET = {
    1'b0, 7'd0, 7'd0, 1'b0, 1'b0, 1'b0, 2'd0, 1'b0, `BRN_UPL_RESULT_RUNNING
  };

  brn_tmr_reg #(
      .WIDTH      (STEP_W),
      .RESET_VALUE(STEP_RESET)
  ) u_step (
      .clk(clk_free),
      .rst_n(rst_n),
      .we(tick_en),
      .wdata({
        bank_index_next,
        read_addr_next,
        answers_next,
        ue_seen_next,
        inflight_next,
        word_valid_next,
        lane_next,
        spare_valid_next,
        outcome_next
      }),
      .q({
        bank_index_reg,
        read_addr_reg,
        answers_reg,
        ue_seen_reg,
        inflight_reg,
        word_valid_reg,
        lane_reg,
        spare_valid_reg,
        outcome_reg
      }),
      .mismatch()
  );


  always @(posedge clk) begin
    if (!rst_n) begin
      crc_reg        <= CRC_INIT;
      done_pulse_reg <= 1'b0;
      rec_valid_reg  <= 1'b0;
      rec_bank_reg   <= 1'b0;
      recover_reg    <= 1'b0;
      log_valid_reg  <= 1'b0;
      log_data_reg   <= {`BRN_LOG_W_ENTRY{1'b0}};
    end else begin
      crc_reg        <= crc_next;
      done_pulse_reg <= done_pulse_next;
      rec_valid_reg  <= rec_valid_next;
      rec_bank_reg   <= rec_bank_next;
      recover_reg    <= recover_next;
      log_valid_reg  <= log_valid_next;
      log_data_reg   <= log_data_next;
    end
  end

  always @(posedge clk) begin
    word_reg  <= word_next;
    spare_reg <= spare_next;
  end

  // ---- Outputs ----------------------------------------------------------------

  // The cleared record keeps its source, version and bad flag.
  assign rec_wr_valid = rec_valid_reg;
  assign rec_wr_bank = rec_bank_reg;
  assign rec_wr_source = records[rec_bank_reg*`BRN_RECORD_W+:`BRN_SOURCE_W];
  assign rec_wr_version = records[rec_bank_reg*`BRN_RECORD_W+`BRN_RECORD_VERSION+:`BRN_VERSION_W];
  assign rec_wr_bad = records[rec_bank_reg*`BRN_RECORD_W+`BRN_RECORD_BAD];

  reg [`BRN_UPL_STATUS_W-1:0] status_word;

  always @* begin
    status_word                      = {`BRN_UPL_STATUS_W{1'b0}};
    status_word[`BRN_UPL_ST_COMMAND] = command_reg;
    status_word[`BRN_UPL_ST_BUSY]    = busy_reg;
    status_word[`BRN_UPL_ST_RESULT]  = result_reg;
    status_word[`BRN_UPL_ST_VALUE]   = value_reg;
  end

  assign upload_status = status_word;
  assign flash_crc = flash_crc_reg;
  assign upload_busy = busy_reg;
  assign upload_done_pulse = done_pulse_reg;
  assign waiting = waiting_reg;
  assign running = (state_reg != ST_IDLE);
  assign recover = recover_reg;
  assign m_log_valid = log_valid_reg;
  assign m_log_data = log_data_reg;

  assign upload_gate_busy = (state_reg != ST_IDLE) || waiting_reg || !pb_init_done ||
      log_valid_reg || done_pulse_reg || rec_valid_reg || recover_reg ||
      (|reg_read_reg) || (|engine_read_reg) || (|scrub_stage_reg) || writeback_reg;

endmodule
