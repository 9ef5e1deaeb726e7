// ============================================================================
// brn_tlm.v : telemetry packetizer with CRC-32 and event log
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct

module brn_tlm (
    input  wire                                             clk_free,
    input  wire                                             rst_n,
    input  wire                                             gate_request,
    output wire                                             init_done,
    output wire                                             busy,
    input  wire [                         `BRN_MTIME_W-1:0] mission_time,
    input  wire                                             log_en,
    input  wire [                          `BRN_TICK_W-1:0] local_tick,
    input  wire                                             raw_en,
    input  wire [                                     15:0] raw_rate,
    input  wire [                                      7:0] raw_burst,
    input  wire [                 2*`BRN_BANK_RECORD_W-1:0] bank_records,
    output wire                                             raw_cnt_valid,
    output wire                                             raw_cnt_parity,
    output wire                                             raw_cnt_sent,
    output wire [                                      1:0] raw_holds_parity,
    input  wire                                             hk_due,
    input  wire [                       `BRN_HK_DATA_W-1:0] hk_data,
    output wire                                             hk_snapshot_pulse,
    output wire                                             hk_skip_pulse,
    output wire                                             m_axis_tvalid,
    input  wire                                             m_axis_tready,
    output wire [                                     31:0] m_axis_tdata,
    output wire                                             m_axis_tlast,
    input  wire                                             s_half_valid,
    output wire                                             s_half_ready,
    input  wire                                             s_half_parity,
    input  wire                                             s_half_flush,
    input  wire                                             s_cnt_valid,
    output wire                                             s_cnt_ready,
    input  wire [                       `BRN_COUNTER_W-1:0] s_cnt_data,
    input  wire                                             s_cnt_last,
    input  wire [                    `BRN_NUM_COUNTERS-1:0] s_cnt_invalid,
    output wire                                             hdr_parity,
    input  wire [                 `BRN_PERIOD_RECORD_W-1:0] hdr_record,
    input  wire [                    `BRN_NUM_CHANNELS-1:0] hdr_chan_mask,
    input  wire                                             s_cls_valid,
    output wire                                             s_cls_ready,
    input  wire [                      `BRN_CLS_LINK_W-1:0] s_cls_data,
    input  wire [                 `BRN_NUM_LOG_SOURCES-1:0] s_log_valid,
    output wire [                 `BRN_NUM_LOG_SOURCES-1:0] s_log_ready,
    input  wire [`BRN_NUM_LOG_SOURCES*`BRN_LOG_W_ENTRY-1:0] s_log_data,
    output wire                                             log_drop_pulse,
    output wire                                             hist_sent,
    input  wire                                             cfg_wr_valid,
    input  wire                                             cfg_wr_bank,
    input  wire [                     `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [                      `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [                      `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    output wire                                             cfg_wr_ready,
    input  wire                                             s_scrub_valid,
    output wire                                             s_scrub_ready,
    input  wire [                    `BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                                             scrub_rsp_valid,
    output wire                                             scrub_rsp_corrected,
    output wire                                             scrub_rsp_uncorrectable,
    output wire [                     `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [                     `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire [                                      1:0] param_ue
);

  // ---- Clock gate --------------------------------------------------------------------

  // Held inside the unit, so its clock tree starts at the clk_free pin
  wire clk;

  brn_clock_gate u_gate (
      .clk     (clk_free),
      .enable  (gate_request),
      .force_on(!rst_n),
      .gclk    (clk)
  );

  localparam [`BRN_LOG_ARG_W-1:0] UNIT_CODE = `BRN_NUM_LOG_SOURCES;
  localparam [15:0] HIST_LENGTH = `BRN_HIST_PAYLOAD_WORDS;
  localparam [15:0] RAW_LENGTH = `BRN_RAW_PAYLOAD_WORDS;
  localparam [15:0] HK_LENGTH = `BRN_HK_PAYLOAD_WORDS;
  localparam [6:0] LAST_RAW_WORD = 7'd18;
  localparam [6:0] LAST_HK_WORD = HK_LENGTH[6:0] - 7'd1;
  localparam [4:0] LOG_PACKET_ENTRIES = 5'd16;
  localparam [6:0] LAST_RECORD_WORD = 7'd7;
  localparam [6:0] LAST_COUNTER_WORD = 7'd63;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam OUT_W = 35;

  // ---- States ----------------------------------------------------------------

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_HEADER = 4'd1;
  localparam [STATE_W-1:0] ST_RECORD = 4'd2;
  localparam [STATE_W-1:0] ST_COUNTERS = 4'd3;
  localparam [STATE_W-1:0] ST_MAP = 4'd4;
  localparam [STATE_W-1:0] ST_LOG = 4'd5;
  localparam [STATE_W-1:0] ST_CRC = 4'd6;
  localparam [STATE_W-1:0] ST_RAW = 4'd7;
  localparam [STATE_W-1:0] ST_HK = 4'd8;

  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_HIST = 2'd0;
  localparam [KIND_W-1:0] KIND_HK = 2'd1;
  localparam [KIND_W-1:0] KIND_RAW = 2'd2;
  localparam [KIND_W-1:0] KIND_LOG = 2'd3;

  reg  [                      STATE_W-1:0] state_reg;
  reg  [                      STATE_W-1:0] state_next;
  reg  [                              6:0] index_reg;
  reg  [                              6:0] index_next;
  reg  [                       KIND_W-1:0] kind_reg;
  reg  [                       KIND_W-1:0] kind_next;
  reg                                      raw_last_reg;
  reg                                      raw_last_next;
  reg  [                             15:0] length_reg;
  reg  [                             15:0] length_next;
  reg  [                              4:0] entries_left_reg;
  reg  [                              4:0] entries_left_next;
  reg  [                              1:0] phase_reg;
  reg  [                              1:0] phase_next;
  wire [                             31:0] sequence_reg;
  reg  [                             31:0] sequence_next;
  reg  [                             31:0] crc_reg;
  reg  [                             31:0] crc_next;
  reg                                      hdr_parity_reg;
  reg                                      hdr_parity_next;
  reg                                      flush_reg;
  reg                                      flush_next;
  reg                                      time_taken_reg;
  reg                                      time_taken_next;
  reg                                      cut_reg;
  reg                                      cut_next;
  reg  [                 `BRN_MTIME_W-1:0] time_reg;
  reg  [            `BRN_NUM_COUNTERS-1:0] invalid_reg;

  // ---- Shared pieces ---------------------------------------------------------

  wire                                     table_rd_valid;
  wire [                              5:0] table_rd_addr;
  wire                                     table_rsp_valid;
  wire [              `BRN_CFG_DATA_W-1:0] table_rsp_data;
  wire                                     table_rsp_uncorrectable;
  wire                                     scrub_busy;
  wire                                     log_entry_valid;
  wire                                     log_entry_pop;
  wire [`BRN_MTIME_W+`BRN_LOG_W_ENTRY-1:0] log_entry_data;
  wire [                              5:0] log_entry_count;
  wire                                     log_busy;
  reg                                      recover;

  brn_tlm_log u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .mission_time  (mission_time),
      .s_log_valid   (s_log_valid),
      .s_log_ready   (s_log_ready),
      .s_log_data    (s_log_data),
      .own_valid     (recover),
      .own_data      ({`BRN_EV_FSM_RECOVER, UNIT_CODE}),
      .entry_valid   (log_entry_valid),
      .entry_pop     (log_entry_pop),
      .entry_data    (log_entry_data),
      .entry_count   (log_entry_count),
      .log_drop_pulse(log_drop_pulse),
      .busy          (log_busy)
  );

  wire [`BRN_ERR_COUNT_W-1:0] fn_corrected_next;
  wire [`BRN_ERR_COUNT_W-1:0] fn_uncorrectable_next;

  brn_tlm_prescale u_prescale (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .cfg_wr_valid           (cfg_wr_valid),
      .cfg_wr_bank            (cfg_wr_bank),
      .cfg_wr_table           (cfg_wr_table),
      .cfg_wr_addr            (cfg_wr_addr),
      .cfg_wr_data            (cfg_wr_data),
      .cfg_wr_ready           (cfg_wr_ready),
      .rd_valid               (table_rd_valid),
      .rd_addr                (table_rd_addr),
      .rsp_valid              (table_rsp_valid),
      .rsp_data               (table_rsp_data),
      .rsp_uncorrectable      (table_rsp_uncorrectable),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (s_scrub_ready),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .fn_corrected           (fn_corrected_next),
      .fn_uncorrectable       (fn_uncorrectable_next),
      .param_ue               (param_ue),
      .scrub_busy             (scrub_busy)
  );

  // ---- Raw events and housekeeping ----------------------------------------------

  wire                        raw_valid;
  wire                        raw_pop;
  wire [`BRN_RAW_ENTRY_W-1:0] raw_entry;
  wire                        raw_busy;

  brn_tlm_raw u_raw (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .mission_time           (mission_time),
      .local_tick             (local_tick),
      .raw_en                 (raw_en),
      .raw_rate               (raw_rate),
      .raw_burst              (raw_burst),
      .bank_records           (bank_records),
      .s_cls_valid            (s_cls_valid),
      .s_cls_ready            (s_cls_ready),
      .s_cls_data             (s_cls_data),
      .table_rd_valid         (table_rd_valid),
      .table_rd_addr          (table_rd_addr),
      .table_rsp_valid        (table_rsp_valid),
      .table_rsp_data         (table_rsp_data),
      .table_rsp_uncorrectable(table_rsp_uncorrectable),
      .raw_cnt_valid          (raw_cnt_valid),
      .raw_cnt_parity         (raw_cnt_parity),
      .raw_cnt_sent           (raw_cnt_sent),
      .raw_holds_parity       (raw_holds_parity),
      .entry_valid            (raw_valid),
      .entry_pop              (raw_pop),
      .entry_data             (raw_entry),
      .busy                   (raw_busy)
  );

  wire        hk_pending;
  wire        hk_start;
  wire        hk_advance;
  wire [31:0] hk_word;

  brn_tlm_hk u_hk (
      .clk              (clk),
      .rst_n            (rst_n),
      .hk_due           (hk_due),
      .hk_data          (hk_data),
      .start            (hk_start),
      .advance          (hk_advance),
      .pending          (hk_pending),
      .word             (hk_word),
      .hk_snapshot_pulse(hk_snapshot_pulse),
      .hk_skip_pulse    (hk_skip_pulse)
  );

  wire             unused_cnt_last = s_cnt_last;
  wire             unused_record_bits = ^hdr_record[`BRN_PERIOD_RECORD_W-1:212];

  // ---- Output skid buffer ------------------------------------------------------

  // Two entries decouple the word source from m_axis_tready. Each entry keeps
  // {histogram, first, last, word} for the send pulse and the time stamp. A histogram
  // packet closed by the source time-out is not marked, so it gives no send pulse.
  wire             out_room;
  wire             out_valid;
  wire [OUT_W-1:0] out_head;
  wire [      1:0] out_count;
  reg              load;
  reg  [     31:0] load_word;
  reg              load_ready;

  wire             load_first = (state_reg == ST_HEADER) && (index_reg == 7'd0);
  wire             load_last = (state_reg == ST_CRC);
  wire             load_hist = (kind_reg == KIND_HIST) && !cut_reg;

  brn_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(load),
      .s_ready(out_room),
      .s_data ({load_hist, load_first, load_last, load_word}),
      .m_valid(out_valid),
      .m_ready(m_axis_tready),
      .m_data (out_head),
      .count  (out_count)
  );

  assign m_axis_tvalid = out_valid;
  assign m_axis_tdata  = out_head[31:0];
  assign m_axis_tlast  = out_valid && out_head[32];

  wire head_first = out_valid && out_head[33];
  wire sent_hist = out_valid && m_axis_tready && out_head[32] && out_head[34];

  // ---- Word source -------------------------------------------------------------

  wire [4:0] log_entries = (log_entry_count > {1'b0, LOG_PACKET_ENTRIES}) ? LOG_PACKET_ENTRIES :
      log_entry_count[4:0];
  wire [15:0] log_length = {10'd0, log_entries, 1'b0} + {11'd0, log_entries};

  wire [31:0] record_word;
  reg [31:0] header_word;
  reg [7:0] packet_type;
  wire [31:0] raw_word;

  always @* begin
    case (kind_reg)
      KIND_HIST: packet_type = `BRN_PKT_HIST;
      KIND_HK:   packet_type = `BRN_PKT_HOUSEKEEPING;
      KIND_RAW:  packet_type = `BRN_PKT_RAW;
      default:   packet_type = `BRN_PKT_LOG;
    endcase
  end

  brn_tlm_payload u_payload (
      .word_index   (index_reg[4:0]),
      .raw_entry    (raw_entry),
      .hdr_record   (hdr_record[211:0]),
      .hdr_chan_mask(hdr_chan_mask),
      .flush        (flush_reg),
      .raw_word     (raw_word),
      .record_word  (record_word)
  );

  always @* begin
    case (index_reg[1:0])
      2'd0: header_word = {packet_type, `BRN_PKT_FORMAT, length_reg};
      2'd1: header_word = sequence_reg;
      2'd2: header_word = time_reg[31:0];
      default: header_word = time_reg[63:32];
    endcase
  end

  // Words 2 and 3 wait for the time of the first offer of word 0
  always @* begin
    load_ready = 1'b0;
    load_word  = header_word;
    case (state_reg)
      ST_HEADER: load_ready = (index_reg[1:0] < 2'd2) || time_taken_reg;
      ST_RECORD: begin
        load_ready = 1'b1;
        load_word  = record_word;
      end
      ST_COUNTERS: begin
        load_ready = s_cnt_valid;
        load_word  = s_cnt_data;
      end
      ST_MAP: begin
        load_ready = 1'b1;
        load_word  = index_reg[0] ? invalid_reg[63:32] : invalid_reg[31:0];
      end
      ST_RAW: begin
        load_ready = 1'b1;
        load_word  = raw_word;
      end
      ST_HK: begin
        load_ready = 1'b1;
        load_word  = hk_word;
      end
      ST_LOG: begin
        load_ready = log_entry_valid;
        load_word  = (phase_reg == 2'd0) ? log_entry_data[31:0] :
                     (phase_reg == 2'd1) ? log_entry_data[63:32] : log_entry_data[95:64];
      end
      ST_CRC: begin
        load_ready = 1'b1;
        load_word  = ~crc_reg;
      end
      default:   load_ready = 1'b0;
    endcase
    load = load_ready && out_room;
  end

  wire [31:0] crc_update;

  brn_crc32 #(
      .DATA_W(32)
  ) u_crc (
      .crc_in (crc_reg),
      .data   (load_word),
      .crc_out(crc_update)
  );

  assign s_cnt_ready = ((state_reg == ST_COUNTERS) && out_room) || (state_reg == ST_IDLE);
  assign log_entry_pop = load && (state_reg == ST_LOG) && (phase_reg == 2'd2);
  assign raw_pop = load && (state_reg == ST_RAW) && (index_reg == LAST_RAW_WORD);
  assign hk_advance = load && (state_reg == ST_HK);

  // ---- Source time-out -----------------------------------------------------------

  // A packet whose word source stays silent while the output has room has lost its
  // state or a count to an upset, for example counters awaited with no readout
  // running. After STALL_LIMIT such ticks the packet is closed with its CRC word.
  localparam STALL_W = 10;
  localparam [STALL_W-1:0] STALL_LIMIT = {STALL_W{1'b1}};

  reg  [STALL_W-1:0] stall_reg;
  wire               starving = (state_reg != ST_IDLE) && out_room && !load_ready;
  wire               stall_out = starving && (stall_reg == STALL_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) stall_reg <= {STALL_W{1'b0}};
    else if (starving) stall_reg <= stall_reg + 1'b1;
    else stall_reg <= {STALL_W{1'b0}};
  end

  // ---- Sequencer ---------------------------------------------------------------

  // A histogram half goes first, then housekeeping; raw events and log
  // entries take turns when both wait.
  wire idle = state_reg == ST_IDLE;
  wire raw_waiting = raw_valid;
  wire log_waiting = log_en && log_entry_valid;
  wire others_clear = init_done && !s_half_valid && !hk_pending;
  wire start_hist = init_done && s_half_valid;
  wire start_hk = init_done && !s_half_valid && hk_pending;
  wire start_raw = others_clear && raw_waiting && (!log_waiting || !raw_last_reg);
  wire start_log = others_clear && log_waiting && (!raw_waiting || raw_last_reg);

  assign hk_start = idle && start_hk;

  assign s_half_ready = (state_reg == ST_IDLE) && init_done;

  always @* begin
    state_next        = state_reg;
    index_next        = index_reg;
    kind_next         = kind_reg;
    raw_last_next     = raw_last_reg;
    length_next       = length_reg;
    entries_left_next = entries_left_reg;
    phase_next        = phase_reg;
    sequence_next     = sequence_reg;
    crc_next          = crc_reg;
    hdr_parity_next   = hdr_parity_reg;
    flush_next        = flush_reg;
    time_taken_next   = time_taken_reg || head_first;
    cut_next          = cut_reg;
    recover           = 1'b0;

    if (load && (state_reg != ST_CRC)) crc_next = crc_update;

    case (state_reg)
      // The time flag is cleared here, not only at a start, so that a packet entered
      // by an upset still stamps the time of its own word 0
      ST_IDLE: begin
        crc_next        = CRC_INIT;
        index_next      = 7'd0;
        time_taken_next = 1'b0;
        cut_next        = 1'b0;
        if (start_hist || start_hk || start_raw || start_log) begin
          state_next = ST_HEADER;
        end
        if (start_hist) begin
          kind_next       = KIND_HIST;
          length_next     = HIST_LENGTH;
          hdr_parity_next = s_half_parity;
          flush_next      = s_half_flush;
        end else if (start_hk) begin
          kind_next   = KIND_HK;
          length_next = HK_LENGTH;
        end else if (start_raw) begin
          kind_next     = KIND_RAW;
          length_next   = RAW_LENGTH;
          raw_last_next = 1'b1;
        end else if (start_log) begin
          kind_next         = KIND_LOG;
          length_next       = log_length;
          entries_left_next = log_entries;
          phase_next        = 2'd0;
          raw_last_next     = 1'b0;
        end
      end

      ST_HEADER: begin
        if (load) begin
          index_next = index_reg + 1'b1;
          if (index_reg[1:0] == 2'd3) begin
            index_next = 7'd0;
            case (kind_reg)
              KIND_HIST: state_next = ST_RECORD;
              KIND_HK:   state_next = ST_HK;
              KIND_RAW:  state_next = ST_RAW;
              default:   state_next = ST_LOG;
            endcase
          end
        end
      end

      ST_RECORD: begin
        if (load) begin
          index_next = index_reg + 1'b1;
          if (index_reg == LAST_RECORD_WORD) begin
            index_next = 7'd0;
            state_next = ST_COUNTERS;
          end
        end
      end

      ST_COUNTERS: begin
        if (load) begin
          index_next = index_reg + 1'b1;
          if (index_reg == LAST_COUNTER_WORD) begin
            index_next = 7'd0;
            state_next = ST_MAP;
          end
        end
      end

      ST_MAP: begin
        if (load) begin
          index_next = index_reg + 1'b1;
          if (index_reg[0]) state_next = ST_CRC;
        end
      end

      ST_RAW: begin
        if (load) begin
          index_next = index_reg + 1'b1;
          if (index_reg == LAST_RAW_WORD) state_next = ST_CRC;
        end
      end

      ST_HK: begin
        if (load) begin
          index_next = index_reg + 1'b1;
          if (index_reg == LAST_HK_WORD) state_next = ST_CRC;
        end
      end

      ST_LOG: begin
        if (load) begin
          phase_next = phase_reg + 1'b1;
          if (phase_reg == 2'd2) begin
            phase_next        = 2'd0;
            entries_left_next = entries_left_reg - 1'b1;
            if (entries_left_reg == 5'd1) state_next = ST_CRC;
          end
        end
      end

      ST_CRC: begin
        if (load) begin
          state_next    = ST_IDLE;
          sequence_next = sequence_reg + 1'b1;
        end
      end

      default: begin
        state_next = ST_IDLE;
        recover    = 1'b1;
      end
    endcase

    if (stall_out) begin
      state_next = ST_CRC;
      cut_next   = 1'b1;
      recover    = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      index_reg        <= 7'd0;
      kind_reg         <= KIND_HIST;
      raw_last_reg     <= 1'b0;
      length_reg       <= 16'd0;
      entries_left_reg <= 5'd0;
      phase_reg        <= 2'd0;
      crc_reg          <= CRC_INIT;
      hdr_parity_reg   <= 1'b0;
      flush_reg        <= 1'b0;
      time_taken_reg   <= 1'b0;
      cut_reg          <= 1'b0;
    end else begin
      state_reg        <= state_next;
      index_reg        <= index_next;
      kind_reg         <= kind_next;
      raw_last_reg     <= raw_last_next;
      length_reg       <= length_next;
      entries_left_reg <= entries_left_next;
      phase_reg        <= phase_next;
      crc_reg          <= crc_next;
      hdr_parity_reg   <= hdr_parity_next;
      flush_reg        <= flush_next;
      time_taken_reg   <= time_taken_next;
      cut_reg          <= cut_next;
    end
  end

  // The packet number would stay offset for good after an upset, so it is voted
  brn_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(32'd0)
  ) u_sequence (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (sequence_next),
      .q       (sequence_reg),
      .mismatch()
  );

  // ---- Captured values -----------------------------------------------------------

  always @(posedge clk) begin
    if (head_first && !time_taken_reg) time_reg <= mission_time;
    if (load && (state_reg == ST_COUNTERS) && (index_reg == LAST_COUNTER_WORD))
      invalid_reg <= s_cnt_invalid;
  end

  // ---- Status ----------------------------------------------------------------------

  reg hist_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) hist_sent_reg <= 1'b0;
    else hist_sent_reg <= sent_hist;
  end

  assign hist_sent = hist_sent_reg;
  assign hdr_parity = hdr_parity_reg;

  assign busy = !init_done || (state_reg != ST_IDLE) || (out_count != 2'd0) || log_busy ||
      hist_sent_reg || raw_busy || hk_pending || hk_snapshot_pulse || hk_skip_pulse || scrub_busy;

  // ---- Functional error report -----------------------------------------------

  // The flags leave a register so that no unit input reaches them in the same tick
  brn_err_report u_err_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .we                (1'b1),
      .corrected_next    (fn_corrected_next),
      .uncorrectable_next(fn_uncorrectable_next),
      .corrected         (fn_corrected),
      .uncorrectable     (fn_uncorrectable)
  );

endmodule
