// ============================================================================
// brn_coinc_checker.sv : assertions for the coincidence unit
// ============================================================================

module brn_coinc_checker #(
    parameter int INGRESS_LATENCY = 4,
    parameter int NUM_SLOTS       = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [           31:0] local_tick,
    input logic [            3:0] trig_valid,
    input logic [           31:0] trig_time,
    input logic [            3:0] pk_valid,
    input logic [           15:0] pk_channel,
    input logic                   cfg_wr_ready,
    input logic [            3:0] cfg_wr_table,
    input logic                   m_evt_valid,
    input logic                   m_evt_ready,
    input logic [          312:0] m_evt_data,
    input logic                   m_fate_valid,
    input logic                   m_fate_ready,
    input logic [            6:0] m_fate_data,
    input logic                   m_log_valid,
    input logic                   m_log_ready,
    input logic [           31:0] m_log_data,
    input logic                   created_valid,
    input logic                   created_parity,
    input logic                   created_deadtime,
    input logic [            1:0] holds_parity,
    input logic [  NUM_SLOTS-1:0] slot_free,
    input logic [  NUM_SLOTS-1:0] slot_open,
    input logic [  NUM_SLOTS-1:0] slot_is_event,
    input logic [  NUM_SLOTS-1:0] slot_is_fate,
    input logic [2*NUM_SLOTS-1:0] slot_fate_flat,
    input logic [  NUM_SLOTS-1:0] slot_parity,
    input logic [4*NUM_SLOTS-1:0] slot_match_flat,
    input logic [  NUM_SLOTS-1:0] alloc_onehot,
    input logic [4*NUM_SLOTS-1:0] join_flat,
    input logic [  NUM_SLOTS-1:0] decide,
    input logic                   tracker_open,
    input logic                   tracker_open_now,
    input logic [            7:0] reload_count_flat
);

  localparam logic [1:0] FATE_NOCOINC = 2'd3;
  localparam logic [5:0] CNT_VETO = 6'd32;
  localparam logic [5:0] CNT_PILEUP = 6'd33;
  localparam logic [5:0] CNT_RELOAD = 6'd36;
  localparam logic [5:0] CNT_NOCOINC = 6'd54;

  // ---- Handshakes ----------------------------------------------------------

  evt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt_data
  ))
  else $error("brn_coinc: event changed or withdrawn before the transfer");

  fate_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fate_valid && !m_fate_ready |=> m_fate_valid && $stable(
      m_fate_data
  ))
  else $error("brn_coinc: fate changed or withdrawn before the transfer");

  log_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_log_valid && !m_log_ready |=> m_log_valid && $stable(
      m_log_data
  ))
  else $error("brn_coinc: log entry changed or withdrawn before the transfer");

  cfg_ready_own_tables :
  assert property (@(posedge clk) cfg_wr_ready |-> cfg_wr_table inside {4'd2, 4'd3})
  else $error("brn_coinc: cfg_wr_ready for table %0d", cfg_wr_table);

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cfg_wr_ready)
  else $error("brn_coinc: configuration write accepted in reset");

  idle_after_reset :
  assert property (@(posedge clk) rst_n && $past(
      !rst_n
  ) |-> !m_evt_valid && !m_fate_valid && !m_log_valid && !created_valid && holds_parity == 2'b00)
  else $error("brn_coinc: output active in the first tick after reset");

  // ---- Inputs as the specification gives them -------------------------------

  trigger_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_valid != 4'd0 |-> trig_time == local_tick - 32'(INGRESS_LATENCY))
  else $error("brn_coinc: trigger time %0d against local tick %0d", trig_time, local_tick);

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    result_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        pk_valid[lane] |-> pk_channel[4*lane+2+:2] == 2'(lane))
    else $error("brn_coinc: result for channel %0d on lane %0d", pk_channel[4*lane+:4], lane);

    logic [NUM_SLOTS-1:0] lane_matches;
    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
      assign lane_matches[slot] = slot_match_flat[4*slot+lane];
    end

    one_match_per_result :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_matches))
    else
      $error("brn_coinc: result of lane %0d matched %0d members", lane, $countones(lane_matches));

    logic [NUM_SLOTS-1:0] joins;
    assign joins = join_flat[lane*NUM_SLOTS+:NUM_SLOTS];

    join_one_open_slot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        joins
    ) && (joins & ~slot_open) == '0)
    else $error("brn_coinc: lane %0d joins %b with open slots %b", lane, joins, slot_open);
  end

  // ---- Slot invariants -----------------------------------------------------

  alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      alloc_onehot
  ) && (alloc_onehot & ~slot_free) == '0)
  else $error("brn_coinc: allocation %b with free slots %b", alloc_onehot, slot_free);

  tracker_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracker_open_now |-> slot_free == '0 && !tracker_open && alloc_onehot == '0)
  else $error("brn_coinc: tracker opened while a slot was free");

  one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(decide))
  else $error("brn_coinc: %0d slots decided in one tick", $countones(decide));

  holds_slot_parity0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (~slot_free & ~slot_parity) != '0 |-> holds_parity[0])
  else $error("brn_coinc: a held slot of parity 0 is missing from holds_parity");

  holds_slot_parity1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (~slot_free & slot_parity) != '0 |-> holds_parity[1])
  else $error("brn_coinc: a held slot of parity 1 is missing from holds_parity");

  holds_created_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      created_valid |-> holds_parity[created_parity])
  else $error("brn_coinc: created pulse of a parity that is not held");

  fate_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fate_valid |-> m_fate_data[5:0] inside {CNT_VETO, CNT_PILEUP, CNT_RELOAD, CNT_NOCOINC})
  else $error("brn_coinc: fate index %0d", m_fate_data[5:0]);

  event_not_piled_up :
  assert property (@(posedge clk) disable iff (!rst_n) m_evt_valid |-> !m_evt_data[312])
  else $error("brn_coinc: event with the double-hit flag left the unit");

  event_pattern :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_evt_valid |-> m_evt_data[55:50] == {m_evt_data[34+15], m_evt_data[34+14],
      m_evt_data[34+13], m_evt_data[34+12], |m_evt_data[34+11:34+6], |m_evt_data[34+5:34]})
  else $error("brn_coinc: event pattern does not match its hit mask");

  // ---- Conservation --------------------------------------------------------

  // Every created trigger leaves as an event or a fate; until then its slot,
  // or for the tracker its pending reload count, holds it.
  logic [31:0] created_count;
  logic [31:0] left_count;
  logic [31:0] held;

  always_comb begin
    held = 32'(reload_count_flat[3:0]) + 32'(reload_count_flat[7:4]);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_is_event[slot]) held++;
      if (slot_is_fate[slot] && slot_fate_flat[2*slot+:2] != FATE_NOCOINC) held++;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      created_count <= '0;
      left_count    <= '0;
    end else begin
      created_count <= created_count + 32'(created_valid && !created_deadtime);
      left_count <= left_count + 32'(m_evt_valid && m_evt_ready) +
          32'(m_fate_valid && m_fate_ready && m_fate_data[5:0] != CNT_NOCOINC);
    end
  end

  conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      created_count + 32'(created_valid && !created_deadtime) == left_count + held)
  else $error("brn_coinc: created %0d, left %0d, held %0d", created_count, left_count, held);

endmodule
