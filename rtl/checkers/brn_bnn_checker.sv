// ============================================================================
// brn_bnn_checker.sv : handshake, queue and pass assertions for brn_bnn
// ============================================================================

module brn_bnn_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         init_done,
    input logic         network_init_done,
    input logic         s_feat_valid,
    input logic         s_feat_ready,
    input logic [541:0] s_feat_data,
    input logic         fate_fifo_ready,
    input logic         m_fate_valid,
    input logic         m_fate_ready,
    input logic [  7:0] m_fate_data,
    input logic         m_cls_valid,
    input logic         m_cls_ready,
    input logic [448:0] m_cls_data,
    input logic         m_log_valid,
    input logic         m_log_ready,
    input logic [ 31:0] m_log_data,
    input logic         reload_req_valid,
    input logic         reload_req_ready,
    input logic         reload_req_bank,
    input logic [  4:0] reload_req_region,
    input logic         outstanding,
    input logic         cfg_wr_valid,
    input logic         cfg_wr_ready,
    input logic [  3:0] cfg_wr_table,
    input logic [ 12:0] cfg_wr_addr,
    input logic [ 31:0] cfg_wr_data,
    input logic         arrival_push,
    input logic         queue_full,
    input logic         queue_pop,
    input logic         queue_empty,
    input logic         net_read_valid,
    input logic         net_read_ready,
    input logic [  8:0] net_read_addr,
    input logic [  1:0] bank_paused,
    input logic         ram_stage_valid,
    input logic         code_stage_valid,
    input logic         row_valid,
    input logic         row_ready,
    input logic         network_select,
    input logic         net_uncorrectable,
    input logic         dec_valid,
    input logic         dec_ue,
    input logic         dec_event,
    input logic         count_valid,
    input logic         count_event,
    input logic         dp_issue,
    input logic [  7:0] dp_issue_row,
    input logic         dp_issue_event,
    input logic         done_fire,
    input logic         done_has_class,
    input logic         finish_event,
    input logic         done_anomalous,
    input logic [  7:0] done_score,
    input logic         dp_load_features,
    input logic [127:0] dp_features,
    input logic         m_anom_start_valid,
    input logic         m_anom_start_ready,
    input logic [127:0] m_anom_start_features,
    input logic         m_anom_start_bank,
    input logic [  2:0] m_anom_start_pass,
    input logic         s_anom_result_valid,
    input logic         s_anom_result_ready,
    input logic [  2:0] s_anom_result_pass,
    input logic [  7:0] s_anom_result_score,
    input logic         s_anom_result_flag,
    input logic         anom_cancel_valid,
    input logic [  2:0] anom_cancel_pass,
    input logic [  2:0] finish_pass
);

  logic       net_read_fire;
  logic [5:0] fate_index;
  logic       table_mine;

  assign net_read_fire = net_read_valid && net_read_ready;
  assign fate_index    = m_fate_data[5:0];
  assign table_mine    = (cfg_wr_table == 4'd6) || (cfg_wr_table == 4'd8);

  // ---- Handshakes ------------------------------------------------------------

  fate_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fate_valid && !m_fate_ready |=> m_fate_valid && $stable(
      m_fate_data
  ))
  else $error("brn_bnn: fate changed or dropped before it was taken");

  class_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cls_valid && !m_cls_ready |=> m_cls_valid && $stable(
      m_cls_data
  ))
  else $error("brn_bnn: class output changed or dropped before it was taken");

  log_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_log_valid && !m_log_ready |=> m_log_valid && $stable(
      m_log_data
  ))
  else $error("brn_bnn: log entry changed or dropped before it was taken");

  reload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reload_req_valid && !reload_req_ready |=>
      reload_req_valid && $stable(
      reload_req_bank
  ) && $stable(
      reload_req_region
  ))
  else $error("brn_bnn: reload request changed or dropped before it was taken");

  feature_source_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_feat_valid && !s_feat_ready |=> s_feat_valid && $stable(
      s_feat_data
  ))
  else $error("brn_bnn: feature source changed or dropped an event before it was taken");

  cfg_source_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_valid && table_mine && !cfg_wr_ready |=>
      cfg_wr_valid && $stable(
      cfg_wr_addr
  ) && $stable(
      cfg_wr_data
  ))
  else $error("brn_bnn: configuration write changed before it was taken");

  // ---- Initialization and acceptance -------------------------------------------

  nothing_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !s_feat_ready && !cfg_wr_ready && !net_read_fire)
  else $error("brn_bnn: transfer accepted before initialization ended");

  init_done_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("brn_bnn: init_done fell without reset");

  // The network memory cut of the classifier proof takes this as given
  network_init_done_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) network_init_done |=> network_init_done)
  else $error("brn_bnn: network memory init_done fell without reset");

  // The write pass starts in the second tick after reset, and its select is seen a tick later
  init_writes_every_tick :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !network_init_done |=> network_select)
  else $error("brn_bnn: network memory idle during initialization");

  arrivals_only_stall_on_fates :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !s_feat_ready |-> !fate_fifo_ready)
  else $error("brn_bnn: feature link stalled while the fate FIFO had room");

  ready_only_for_own_tables :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_wr_ready |-> cfg_wr_valid && table_mine)
  else $error("brn_bnn: ready raised for a table of another unit");

  // ---- Queue -------------------------------------------------------------------

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_push |-> !queue_full)
  else $error("brn_bnn: event pushed into a full queue");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty)
  else $error("brn_bnn: pop from an empty queue");

  // ---- Fates and classes ---------------------------------------------------------

  fate_counter_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fate_valid |-> fate_index < 6'd32 || fate_index == 6'd34 || fate_index == 6'd35 ||
      fate_index == 6'd36)
  else $error("brn_bnn: fate with counter %0d", fate_index);

  winner_not_below_runner_up :
  assert property (@(posedge clk) disable iff (!rst_n) m_cls_valid |-> $signed(
      m_cls_data[57:40]
  ) >= $signed(
      m_cls_data[75:58]
  ))
  else $error("brn_bnn: winning score below the runner-up");

  // ---- Pass ----------------------------------------------------------------------

  // A pass starts in the tick before its row 0 request rises, and that is the tick in
  // which its bank must not be paused. A pass that started before its bank paused keeps
  // reading its rows in order until row 135 or until one of its rows fails ECC.
  logic       read_valid_last;
  logic [1:0] paused_last;
  logic       pass_open_reg;
  logic       pass_bank_reg;
  logic       pass_event_reg;
  logic [7:0] pass_row_reg;
  logic       pass_request;
  logic       pass_started_running;
  logic       pass_owns_read;

  assign pass_request = net_read_valid && net_read_addr[7:0] == 8'd0 && !read_valid_last;
  assign pass_started_running = !paused_last[net_read_addr[8]];
  assign pass_owns_read = pass_request ? pass_started_running :
      pass_open_reg && net_read_addr[8] == pass_bank_reg && net_read_addr[7:0] == pass_row_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_last <= 1'b0;
      paused_last     <= 2'b00;
      pass_open_reg   <= 1'b0;
      pass_bank_reg   <= 1'b0;
      pass_event_reg  <= 1'b0;
      pass_row_reg    <= 8'd0;
    end else begin
      read_valid_last <= net_read_valid;
      paused_last     <= bank_paused;

      if (pass_request) begin
        pass_open_reg  <= pass_started_running;
        pass_bank_reg  <= net_read_addr[8];
        pass_event_reg <= dp_issue_event;
        pass_row_reg   <= 8'd0;
      end
      if (net_read_fire) begin
        pass_row_reg <= net_read_addr[7:0] + 8'd1;
        if (net_read_addr[7:0] == 8'd135) pass_open_reg <= 1'b0;
      end
      if (dec_valid && dec_ue && dec_event == pass_event_reg) pass_open_reg <= 1'b0;
    end
  end

  no_pass_start_on_paused_bank :
  assert property (@(posedge clk) disable iff (!rst_n) pass_request |-> pass_started_running)
  else $error("brn_bnn: pass started for a paused bank");

  no_read_of_paused_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      net_read_fire && bank_paused[net_read_addr[8]] |-> pass_owns_read)
  else $error("brn_bnn: row read of a paused bank outside a pass started before the pause");

  layer_waits_for_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      net_read_fire && (net_read_addr[7:0] == 8'd64 || net_read_addr[7:0] == 8'd128) |->
      !ram_stage_valid && !code_stage_valid)
  else $error("brn_bnn: layer started before the previous layer was decoded");

  row_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) net_read_fire |-> net_read_addr[7:0] < 8'd136)
  else $error("brn_bnn: read of an unused network row");

  write_waits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> ##[0:16] row_ready)
  else $error("brn_bnn: network row write waited more than 16 ticks");

  // ---- Failed weight words ---------------------------------------------------------

  // An event is tainted from the tick its failed row is decoded until a new event with
  // the same event bit reads its row 0
  logic [1:0] tainted;

  always_ff @(posedge clk) begin
    if (!rst_n) tainted <= 2'b00;
    else begin
      if (dp_issue && dp_issue_row == 8'd0) tainted[dp_issue_event] <= 1'b0;
      if (dec_valid && dec_ue) tainted[dec_event] <= 1'b1;
    end
  end

  ue_flag_reaches_datapath :
  assert property (@(posedge clk) disable iff (!rst_n) code_stage_valid && net_uncorrectable |=> dec_ue)
  else $error("brn_bnn: an uncorrectable row reached the datapath unflagged");

  failed_row_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_ue |=> !count_valid)
  else $error("brn_bnn: a row that failed ECC entered the popcount");

  no_rows_after_failed_row :
  assert property (@(posedge clk) disable iff (!rst_n) count_valid |-> !tainted[count_event])
  else $error("brn_bnn: a row was counted for an event after one of its rows failed ECC");

  no_class_after_failed_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_fire && done_has_class |-> !tainted[finish_event])
  else $error("brn_bnn: an event was classified after one of its rows failed ECC");

  // ---- Anomaly link ----------------------------------------------------------------

  logic       start_fire;
  logic       result_fire;
  logic [2:0] start_pass;
  logic [2:0] result_pass;
  logic [2:0] starts_taken;
  logic [7:0] pass_open;
  logic [7:0] result_taken;
  logic [7:0] taken_flag;
  logic [7:0] taken_score      [8];
  logic       last_taken_valid;
  logic [2:0] last_taken_pass;

  assign start_fire  = m_anom_start_valid && m_anom_start_ready;
  assign result_fire = s_anom_result_valid && s_anom_result_ready;
  assign start_pass  = m_anom_start_pass;
  assign result_pass = s_anom_result_pass;

  // A number is open from its start until its result is taken or it is cancelled. The
  // result taken for each number is kept until the number starts again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starts_taken     <= 3'd0;
      pass_open        <= 8'd0;
      result_taken     <= 8'd0;
      last_taken_valid <= 1'b0;
    end else begin
      if (start_fire) starts_taken <= starts_taken + 3'd1;
      if (anom_cancel_valid) pass_open[anom_cancel_pass] <= 1'b0;
      if (result_fire) begin
        pass_open[result_pass]    <= 1'b0;
        result_taken[result_pass] <= 1'b1;
        taken_flag[result_pass]   <= s_anom_result_flag;
        taken_score[result_pass]  <= s_anom_result_score;
        last_taken_valid          <= 1'b1;
        last_taken_pass           <= result_pass;
      end
      if (start_fire) begin
        pass_open[start_pass]    <= 1'b1;
        result_taken[start_pass] <= 1'b0;
      end
    end
  end

  anom_start_in_pass_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_anom_start_valid |-> dp_load_features && m_anom_start_features == dp_features)
  else $error("brn_bnn: anomaly start outside a pass start tick or with other features");

  anom_start_row_0_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_anom_start_valid |=> net_read_valid && net_read_addr == {$past(
      m_anom_start_bank
  ), 8'd0})
  else $error("brn_bnn: anomaly start not followed by row 0 of its bank");

  anom_start_offered_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_anom_start_valid |=> !m_anom_start_valid)
  else $error("brn_bnn: anomaly start offered in two ticks");

  anom_pass_counts_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_anom_start_valid |-> start_pass == starts_taken)
  else $error("brn_bnn: anomaly pass number %0d after %0d starts", start_pass, starts_taken);

  anom_cancel_of_open_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      anom_cancel_valid |-> pass_open[anom_cancel_pass])
  else
    $error("brn_bnn: cancel of pass %0d, which is not started or already taken", anom_cancel_pass);

  // Only the result of the newest pass can hold the link, while its event is in its pass.
  // The link is also held in a tick that sends a cancel, which covers the time-out
  // cancel and its held copy.
  anom_result_held_for_newest_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_anom_result_ready |->
      (last_taken_valid && last_taken_pass == starts_taken - 3'd1) || anom_cancel_valid)
  else $error("brn_bnn: anomaly results held off behind a result of an older pass");

  anom_flag_needs_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_fire && done_has_class && done_anomalous |->
      result_taken[finish_pass] && taken_flag[finish_pass])
  else $error("brn_bnn: class record of a flagged event without its anomaly result");

  anom_score_of_own_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_fire && done_has_class && done_score != 8'd0 |->
      result_taken[finish_pass] && done_score == taken_score[finish_pass])
  else
    $error(
        "brn_bnn: class record score %0d is not the result of pass %0d", done_score, finish_pass
    );

  anom_fate_of_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fate_valid && m_fate_data[7] |-> fate_index < 6'd32 || fate_index == 6'd34)
  else $error("brn_bnn: anomalous bit on fate %0d", fate_index);

  one_reload_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) reload_req_valid |-> !outstanding)
  else $error("brn_bnn: second reload requested while one is outstanding");

endmodule
