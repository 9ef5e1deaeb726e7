// ============================================================================
// brn_tlm_checker.sv : packet framing, stream and log intake assertions
// ============================================================================

module brn_tlm_checker #(
    parameter int SOURCES = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init_done,
    input logic               busy,
    input logic               m_axis_tvalid,
    input logic               m_axis_tready,
    input logic [       31:0] m_axis_tdata,
    input logic               m_axis_tlast,
    input logic               s_half_valid,
    input logic               s_half_ready,
    input logic               s_cnt_valid,
    input logic               s_cnt_ready,
    input logic               s_cnt_last,
    input logic               s_cls_valid,
    input logic               s_cls_ready,
    input logic [SOURCES-1:0] s_log_valid,
    input logic [SOURCES-1:0] s_log_ready,
    input logic               hist_sent,
    input logic               cfg_wr_valid,
    input logic               cfg_wr_ready,
    input logic [        3:0] cfg_wr_table,
    input logic [        3:0] state,
    input logic [        6:0] index,
    input logic               recover,
    input logic               stall_out,
    input logic               own_pending,
    input logic               raw_holding,
    input logic [        2:0] raw_step,
    input logic               raw_table_read,
    input logic [        4:0] raw_table_word,
    input logic               raw_flagged,
    input logic               raw_ambiguous,
    input logic               raw_class_hit,
    input logic               raw_anomaly_hit,
    input logic               raw_cnt_valid,
    input logic               raw_cnt_parity,
    input logic [        1:0] raw_holds_parity,
    input logic               hk_due,
    input logic               hk_pending,
    input logic               hk_skip_pulse
);

  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_COUNTERS = 4'd3;
  localparam logic [3:0] ST_CRC = 4'd6;

  // A $past value is taken only when no reset edge lies between its tick and this one
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  // ---- Stream --------------------------------------------------------------

  stream_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("brn_tlm: stream word dropped or changed while stalled");

  stream_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid && !m_axis_tlast)
  else $error("brn_tlm: stream valid in the tick after a reset tick");

  last_only_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tlast |-> m_axis_tvalid)
  else $error("brn_tlm: tlast without tvalid");

  // Every packet is 4 + N + 1 words, N from word 0
  logic [15:0] word_count;
  logic [15:0] payload_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_count    <= '0;
      payload_words <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      word_count <= m_axis_tlast ? 16'd0 : word_count + 16'd1;
      if (word_count == 16'd0) payload_words <= m_axis_tdata[15:0];
    end
  end

  // A packet closed by the source time-out ends early, with its CRC word
  logic cut_short;

  always_ff @(posedge clk) begin
    if (!rst_n) cut_short <= 1'b0;
    else if (stall_out) cut_short <= 1'b1;
    else if (m_axis_tvalid && m_axis_tready && m_axis_tlast) cut_short <= 1'b0;
  end

  packet_length_matches_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && word_count != 16'd0 && !cut_short && !stall_out |->
      m_axis_tlast == (word_count == payload_words + 16'd4))
  else $error("brn_tlm: tlast not on word 4 + N");

  cut_short_never_long :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && cut_short |-> word_count <= payload_words + 16'd4)
  else $error("brn_tlm: a cut-short packet runs past its length");

  packet_format_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && word_count == 16'd0 |->
      m_axis_tdata[23:16] == 8'd1 && m_axis_tdata[31:24] >= 8'd1 && m_axis_tdata[31:24] <= 8'd4 &&
      !m_axis_tlast)
  else $error("brn_tlm: bad packet type or format in word 0");

  hist_sent_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && hist_sent |-> $past(
      m_axis_tvalid && m_axis_tready && m_axis_tlast
  ))
  else $error("brn_tlm: hist_sent without a packet end");

  cut_short_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && hist_sent |-> !$past(
      cut_short
  ))
  else $error("brn_tlm: hist_sent for a packet cut short by the time-out");

  // ---- Inputs ----------------------------------------------------------------

  no_transfer_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !s_half_ready && !s_cls_ready && !cfg_wr_ready && !m_axis_tvalid)
  else $error("brn_tlm: transfer before initialization");

  half_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_half_valid && !s_half_ready |=> s_half_valid)
  else $error("brn_tlm: offered half withdrawn");

  counter_last_on_word_63 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cnt_valid && s_cnt_ready && state == ST_COUNTERS |-> s_cnt_last == (index == 7'd63))
  else $error("brn_tlm: counter stream out of step with the packet");

  stray_counters_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cnt_valid && s_cnt_ready |-> state == ST_COUNTERS || state == ST_IDLE)
  else $error("brn_tlm: counter taken outside the counter words");

  cfg_ready_only_for_prescale :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_ready |-> cfg_wr_valid && cfg_wr_table == 4'd7)
  else $error("brn_tlm: configuration write taken for another table");

  // ---- Log intake ------------------------------------------------------------

  log_one_source_a_tick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      s_log_ready
  ) && (s_log_ready & ~s_log_valid) == '0)
  else $error("brn_tlm: log ready to several sources or to an idle one");

  generate
    for (genvar source = 1; source < SOURCES; source++) begin : g_priority
      log_lowest_source_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_log_ready[source] |-> s_log_valid[source-1:0] == '0)
      else $error("brn_tlm: log source %0d taken before a lower one", source);
    end
  endgenerate

  // ---- Clock request and recovery ------------------------------------------------

  busy_while_sending :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid || state != ST_IDLE |-> busy)
  else $error("brn_tlm: busy low while a packet is held");

  illegal_state_recovers :
  assert property (@(posedge clk) disable iff (!rst_n)
      recover && !stall_out |=> state == ST_IDLE && own_pending)
  else $error("brn_tlm: illegal state not recovered and logged");

  stall_closes_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      stall_out |-> recover ##1 state == ST_CRC && own_pending)
  else $error("brn_tlm: source time-out did not close the packet and log it");

  // ---- Raw events and housekeeping ---------------------------------------------

  sampler_takes_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) raw_holding |-> !s_cls_ready)
  else $error("brn_tlm: class record taken while the sampler holds one");

  raw_count_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_cnt_valid |-> raw_holds_parity[raw_cnt_parity])
  else $error("brn_tlm: raw count of a parity the sampler does not hold");

  // One table read for the class or ambiguous word, and for a flagged class event a
  // second one of word 16 in the next tick
  localparam logic [2:0] RAW_READ = 3'd1;
  localparam logic [2:0] RAW_WAIT = 3'd2;
  localparam logic [2:0] RAW_CREDIT = 3'd4;

  raw_reads_in_read_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_table_read |-> raw_step == RAW_READ || raw_step == RAW_WAIT)
  else $error("brn_tlm: prescale table read outside the read steps of the sampler");

  raw_second_read_only_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_table_read && raw_step == RAW_WAIT |->
      raw_flagged && !raw_ambiguous && raw_table_word == 5'd16)
  else $error("brn_tlm: second prescale read for an event that is not a flagged class event");

  raw_flagged_reads_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_step == RAW_WAIT && raw_flagged && !raw_ambiguous |-> raw_table_read)
  else $error("brn_tlm: flagged class event without its ANOMALY prescale read");

  raw_anomaly_hit_only_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_step == RAW_CREDIT && raw_anomaly_hit |-> raw_flagged)
  else $error("brn_tlm: the anomaly count selected an event that is not flagged");

  // The token bucket is tested once for each taken record
  logic raw_counted;

  always_ff @(posedge clk) begin
    if (!rst_n) raw_counted <= 1'b0;
    else if (s_cls_valid && s_cls_ready) raw_counted <= 1'b0;
    else if (raw_cnt_valid) raw_counted <= 1'b1;
  end

  raw_one_count_per_event :
  assert property (@(posedge clk) disable iff (!rst_n) raw_cnt_valid |-> !raw_counted)
  else $error("brn_tlm: second raw count for one class record");

  raw_holds_one_parity :
  assert property (@(posedge clk) disable iff (!rst_n) raw_holds_parity != 2'b11)
  else $error("brn_tlm: sampler holds both parities");

  hk_skip_only_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && hk_skip_pulse |-> $past(
      hk_due && hk_pending
  ))
  else $error("brn_tlm: housekeeping skip without a pending packet");

  cover_raw_count :
  cover property (@(posedge clk) disable iff (!rst_n) raw_cnt_valid);

  cover_raw_anomaly_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      raw_step == RAW_CREDIT && raw_anomaly_hit && !raw_class_hit);

  cover_raw_both_counts :
  cover property (@(posedge clk) disable iff (!rst_n)
      raw_step == RAW_CREDIT && raw_anomaly_hit && raw_class_hit);

  cover_hk_skip :
  cover property (@(posedge clk) disable iff (!rst_n) hk_skip_pulse);

  cover_stalled_stream :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

endmodule
