// ============================================================================
// brn_tlm.v : telemetry packetizer with CRC-32 and event log
// ============================================================================

`include "brn_defs.vh"

module brn_tlm (
    input  wire                                             clk,
    input  wire                                             rst_n,
    output wire                                             init_done,
    output wire                                             busy,
    input  wire [                         `BRN_MTIME_W-1:0] mission_time,
    input  wire                                             log_en,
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
    output wire                                             cfg_wr_ready
);

  localparam [`BRN_LOG_ARG_W-1:0] UNIT_CODE = `BRN_NUM_LOG_SOURCES;
  localparam [15:0] HIST_LENGTH = `BRN_HIST_PAYLOAD_WORDS;
  localparam [4:0] LOG_PACKET_ENTRIES = 5'd16;
  localparam [6:0] LAST_RECORD_WORD = 7'd7;
  localparam [6:0] LAST_COUNTER_WORD = 7'd63;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam OUT_W = 35;

  // ---- States ----------------------------------------------------------------

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_HEADER = 3'd1;
  localparam [STATE_W-1:0] ST_RECORD = 3'd2;
  localparam [STATE_W-1:0] ST_COUNTERS = 3'd3;
  localparam [STATE_W-1:0] ST_MAP = 3'd4;
  localparam [STATE_W-1:0] ST_LOG = 3'd5;
  localparam [STATE_W-1:0] ST_CRC = 3'd6;

  reg  [                      STATE_W-1:0] state_reg;
  reg  [                      STATE_W-1:0] state_next;
  reg  [                              6:0] index_reg;
  reg  [                              6:0] index_next;
  reg                                      hist_packet_reg;
  reg                                      hist_packet_next;
  reg  [                             15:0] length_reg;
  reg  [                             15:0] length_next;
  reg  [                              4:0] entries_left_reg;
  reg  [                              4:0] entries_left_next;
  reg  [                              1:0] phase_reg;
  reg  [                              1:0] phase_next;
  reg  [                             31:0] sequence_reg;
  reg  [                             31:0] sequence_next;
  reg  [                             31:0] crc_reg;
  reg  [                             31:0] crc_next;
  reg                                      hdr_parity_reg;
  reg                                      hdr_parity_next;
  reg                                      flush_reg;
  reg                                      flush_next;
  reg                                      time_taken_reg;
  reg                                      time_taken_next;
  reg  [                 `BRN_MTIME_W-1:0] time_reg;
  reg  [            `BRN_NUM_COUNTERS-1:0] invalid_reg;

  // ---- Shared pieces ---------------------------------------------------------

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

  brn_tlm_prescale u_prescale (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .cfg_wr_valid(cfg_wr_valid),
      .cfg_wr_bank (cfg_wr_bank),
      .cfg_wr_table(cfg_wr_table),
      .cfg_wr_addr (cfg_wr_addr),
      .cfg_wr_data (cfg_wr_data),
      .cfg_wr_ready(cfg_wr_ready)
  );

  // Classified events are taken and discarded until raw-event packets exist
  assign s_cls_ready = init_done;
  wire             unused_cls = s_cls_valid ^ (^s_cls_data);
  wire             unused_cnt_last = s_cnt_last;
  wire             unused_record_bits = ^hdr_record[`BRN_PERIOD_RECORD_W-1:212];

  // ---- Output skid buffer ------------------------------------------------------

  // Two entries decouple the word source from m_axis_tready. Each entry keeps
  // {histogram, first, last, word} for the send pulse and the time stamp.
  wire             out_room;
  wire             out_valid;
  wire [OUT_W-1:0] out_head;
  wire [      1:0] out_count;
  reg              load;
  reg  [     31:0] load_word;
  reg              load_ready;

  wire             load_first = (state_reg == ST_HEADER) && (index_reg == 7'd0);
  wire             load_last = (state_reg == ST_CRC);

  brn_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(load),
      .s_ready(out_room),
      .s_data ({hist_packet_reg, load_first, load_last, load_word}),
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

  reg [31:0] record_word;
  reg [31:0] header_word;

  always @* begin
    case (index_reg[2:0])
      3'd0: record_word = hdr_record[31:0];
      3'd1: record_word = hdr_record[63:32];
      3'd2: record_word = hdr_record[95:64];
      3'd3: record_word = hdr_record[127:96];
      3'd4: record_word = hdr_record[159:128];
      3'd5: record_word = hdr_record[191:160];
      3'd6:
      record_word = {5'd0, flush_reg, hdr_record[211], hdr_record[210], 6'd0, hdr_record[209:192]};
      default: record_word = {16'd0, hdr_chan_mask};
    endcase
  end

  always @* begin
    case (index_reg[1:0])
      2'd0:
      header_word = {hist_packet_reg ? `BRN_PKT_HIST : `BRN_PKT_LOG, `BRN_PKT_FORMAT, length_reg};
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

  assign s_cnt_ready   = ((state_reg == ST_COUNTERS) && out_room) || (state_reg == ST_IDLE);
  assign log_entry_pop = load && (state_reg == ST_LOG) && (phase_reg == 2'd2);

  // ---- Sequencer ---------------------------------------------------------------

  wire start_hist = init_done && s_half_valid;
  wire start_log = init_done && !s_half_valid && log_en && log_entry_valid;

  assign s_half_ready = (state_reg == ST_IDLE) && init_done;

  always @* begin
    state_next        = state_reg;
    index_next        = index_reg;
    hist_packet_next  = hist_packet_reg;
    length_next       = length_reg;
    entries_left_next = entries_left_reg;
    phase_next        = phase_reg;
    sequence_next     = sequence_reg;
    crc_next          = crc_reg;
    hdr_parity_next   = hdr_parity_reg;
    flush_next        = flush_reg;
    time_taken_next   = time_taken_reg || head_first;
    recover           = 1'b0;

    if (load && (state_reg != ST_CRC)) crc_next = crc_update;

    case (state_reg)
      ST_IDLE: begin
        crc_next   = CRC_INIT;
        index_next = 7'd0;
        if (start_hist || start_log) begin
          state_next       = ST_HEADER;
          hist_packet_next = start_hist;
          time_taken_next  = 1'b0;
        end
        if (start_hist) begin
          length_next     = HIST_LENGTH;
          hdr_parity_next = s_half_parity;
          flush_next      = s_half_flush;
        end else if (start_log) begin
          length_next       = log_length;
          entries_left_next = log_entries;
          phase_next        = 2'd0;
        end
      end

      ST_HEADER: begin
        if (load) begin
          index_next = index_reg + 1'b1;
          if (index_reg[1:0] == 2'd3) begin
            index_next = 7'd0;
            state_next = hist_packet_reg ? ST_RECORD : ST_LOG;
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
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      index_reg        <= 7'd0;
      hist_packet_reg  <= 1'b0;
      length_reg       <= 16'd0;
      entries_left_reg <= 5'd0;
      phase_reg        <= 2'd0;
      sequence_reg     <= 32'd0;
      crc_reg          <= CRC_INIT;
      hdr_parity_reg   <= 1'b0;
      flush_reg        <= 1'b0;
      time_taken_reg   <= 1'b0;
    end else begin
      state_reg        <= state_next;
      index_reg        <= index_next;
      hist_packet_reg  <= hist_packet_next;
      length_reg       <= length_next;
      entries_left_reg <= entries_left_next;
      phase_reg        <= phase_next;
      sequence_reg     <= sequence_next;
      crc_reg          <= crc_next;
      hdr_parity_reg   <= hdr_parity_next;
      flush_reg        <= flush_next;
      time_taken_reg   <= time_taken_next;
    end
  end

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
      hist_sent_reg;

endmodule
