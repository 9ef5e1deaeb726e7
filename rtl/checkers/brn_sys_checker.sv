// ============================================================================
// brn_sys_checker.sv : bus, period and timing assertions for brn_sys
// ============================================================================

module brn_sys_checker #(
    parameter int FLY_W = 26
) (
    input logic             clk,
    input logic             rst_n,
    // Bus
    input logic             init_seen,
    input logic             s_axil_awvalid,
    input logic             s_axil_awready,
    input logic             s_axil_wvalid,
    input logic             s_axil_wready,
    input logic             s_axil_bvalid,
    input logic             s_axil_bready,
    input logic [      1:0] s_axil_bresp,
    input logic             s_axil_arvalid,
    input logic             s_axil_arready,
    input logic             s_axil_rvalid,
    input logic             s_axil_rready,
    input logic [     31:0] s_axil_rdata,
    input logic [      1:0] s_axil_rresp,
    input logic [      2:0] w_state,
    input logic [      1:0] r_state,
    // Time
    input logic [     31:0] local_tick,
    input logic [     63:0] mission_time,
    input logic             second_tick,
    input logic             pps_edge,
    input logic             time_arm,
    input logic [FLY_W-1:0] flywheel,
    input logic [     23:0] pps_tol,
    // Periods
    input logic             cur_parity,
    input logic             cur_bank,
    input logic             processing_en,
    input logic             boundary_pulse,
    input logic [     31:0] period_num,
    input logic             deferred,
    input logic             activate_valid,
    input logic             activate_ready,
    // Commands
    input logic             cfg_busy,
    input logic             reboot_req,
    input logic             cmd_clear_valid,
    input logic [      1:0] cmd_rail,
    input logic [     31:0] rail_status,
    // Log
    input logic             m_log_valid,
    input logic             m_log_ready,
    input logic [     31:0] m_log_data,
    // Activity
    input logic [     31:0] act_ticks,
    input logic [    319:0] act_counts
);

  localparam logic [FLY_W-1:0] TICKS_PER_SECOND = FLY_W'(64000000);
  localparam logic [2:0] W_RESP = 3'd4;
  localparam logic [1:0] R_RESP = 2'd2;
  localparam logic [2:0] W_EXEC = 3'd3;
  localparam logic [1:0] R_EXEC = 2'd1;
  localparam int EXEC_LIMIT = 256;

  // A $past value is taken only when no reset edge lies between its tick and this one
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  // ---- Reset and initialization ---------------------------------------------

  quiet_after_reset_edge :
  assert property (@(posedge clk) !rst_n |=> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !m_log_valid && !reboot_req)
  else $error("brn_sys: a port is active in reset");

  ready_waits_for_init :
  assert property (@(posedge clk) !init_seen |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready)
  else $error("brn_sys: bus ready before initialization");

  // ---- Bus handshakes ---------------------------------------------------------

  bresp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("brn_sys: write response dropped or changed before it was taken");

  rdata_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("brn_sys: read data dropped or changed before it was taken");

  one_write_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_awvalid && s_axil_awready) || (s_axil_wvalid && s_axil_wready) |-> !s_axil_bvalid)
  else $error("brn_sys: write accepted while a response is pending");

  one_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready |-> !s_axil_rvalid)
  else $error("brn_sys: read accepted while a response is pending");

  write_state_recovers :
  assert property (@(posedge clk) disable iff (!rst_n) w_state > W_RESP |=> w_state == 3'd0)
  else $error("brn_sys: write channel did not leave an illegal state");

  read_state_recovers :
  assert property (@(posedge clk) disable iff (!rst_n) r_state > R_RESP |=> r_state == 2'd0)
  else $error("brn_sys: read channel did not leave an illegal state");

  // ---- Log stream --------------------------------------------------------------

  log_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_log_valid && !m_log_ready |=> m_log_valid && $stable(
      m_log_data
  ))
  else $error("brn_sys: log entry dropped or changed before it was taken");

  // ---- Time ----------------------------------------------------------------------

  local_tick_counts :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> local_tick == $past(
      local_tick
  ) + 32'd1)
  else $error("brn_sys: local tick skipped");

  mission_time_counts_or_loads :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && mission_time != $past(
      mission_time
  ) + 64'd1 |-> pps_edge && time_arm)
  else $error("brn_sys: mission time changed without an armed PPS edge");

  flywheel_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) flywheel < TICKS_PER_SECOND)
  else $error("brn_sys: flywheel count out of range");

  // The registered second tick equals the rule table applied in its own tick
  second_tick_follows_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_tick == (pps_edge ? flywheel > FLY_W'(pps_tol) : flywheel >= TICKS_PER_SECOND - 1))
  else $error("brn_sys: second tick differs from the second-tick rules");

  second_ticks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) second_tick |=> !second_tick)
  else $error("brn_sys: second ticks in adjacent ticks");

  // ---- Periods ---------------------------------------------------------------------

  bank_changes_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && (cur_bank != $past(
      cur_bank
  ) || cur_parity != $past(
      cur_parity
  )) |-> boundary_pulse)
  else $error("brn_sys: bank or parity changed outside a boundary");

  boundary_numbers_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && boundary_pulse |-> processing_en && (period_num == $past(
      period_num
  ) + 32'd1 || (!$past(
      processing_en
  ) && period_num == 32'd0)))
  else $error("brn_sys: boundary without the next period number");

  deferral_needs_periods :
  assert property (@(posedge clk) disable iff (!rst_n) deferred |-> processing_en)
  else $error("brn_sys: deferral before the first activation");

  activate_ready_answers :
  assert property (@(posedge clk) disable iff (!rst_n) activate_ready |-> activate_valid)
  else $error("brn_sys: activate_ready without a request");

  activate_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      activate_valid && !activate_ready |=> activate_valid)
  else $error("brn_sys: configuration engine withdrew an activation");

  // ---- Commands --------------------------------------------------------------------

  logic [31:0] rail_status_last;
  logic [ 2:0] cleared_rail_state;

  always_ff @(posedge clk) rail_status_last <= rail_status;

  assign cleared_rail_state = rail_status_last[4*cmd_rail+:3];

  reboot_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && reboot_req |-> !$past(
      cfg_busy
  ))
  else $error("brn_sys: reboot requested while the engine was busy");

  clear_only_dead_rail :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && cmd_clear_valid |-> cleared_rail_state == 3'd5)
  else $error("brn_sys: RAIL_CLEAR issued for a rail that is not off for good");

  // ---- Activity ----------------------------------------------------------------------

  for (genvar index = 0; index < 10; index++) begin : g_activity
    activity_within_ticks :
    assert property (@(posedge clk) disable iff (!rst_n) act_counts[32*index+:32] <= act_ticks)
    else $error("brn_sys: activity counter %0d above ACT_TICKS", index);
  end

  // ---- Bus progress --------------------------------------------------------------

  // A page-buffer access ends by tick E + 255 at the latest, so the bus always answers
  int w_exec_ticks;
  int r_exec_ticks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_exec_ticks <= 0;
      r_exec_ticks <= 0;
    end else begin
      w_exec_ticks <= (w_state == W_EXEC) ? w_exec_ticks + 1 : 0;
      r_exec_ticks <= (r_state == R_EXEC) ? r_exec_ticks + 1 : 0;
    end
  end

  write_execution_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) w_state == W_EXEC |-> w_exec_ticks < EXEC_LIMIT)
  else $error("brn_sys: write held in execution for %0d ticks", w_exec_ticks + 1);

  read_execution_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) r_state == R_EXEC |-> r_exec_ticks < EXEC_LIMIT)
  else $error("brn_sys: read held in execution for %0d ticks", r_exec_ticks + 1);

endmodule
