// ============================================================================
// brn_shaper_checker.sv : result accounting and queue assertions of the shaper
// ============================================================================

module brn_shaper_checker #(
    parameter int MAX_OUTSTANDING = 40,
    parameter int MAX_SPAN        = 96,
    parameter int DRAIN_TICKS     = 40
) (
    input logic        clk,
    input logic        rst_n,
    input logic        smp_valid,
    input logic [ 1:0] smp_slot,
    input logic [ 3:0] smp_trigger,
    input logic [ 3:0] cfg_wr_table,
    input logic        cfg_wr_ready,
    input logic [ 3:0] pk_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the lane bits of each channel number are checked
    input logic [15:0] pk_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [63:0] pk_height,
    input logic [ 3:0] pk_pileup,
    input logic [ 3:0] queue_push,
    input logic [ 3:0] queue_ready,
    input logic [ 3:0] p_read_match,
    input logic [ 3:0] q_read_match,
    input logic        m_log_valid,
    input logic        m_log_ready,
    input logic [31:0] m_log_data,
    input logic        log_drop_pulse,
    input logic [ 2:0] fn_uncorrectable,
    input logic        init_done
);

  // A $past value is taken only when no reset edge lies between its tick and this one
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  // ---- Per-lane accounting -------------------------------------------------

  // Every trigger on the sample link gives exactly one result on its lane
  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    logic [7:0] outstanding;
    logic       taken;

    assign taken = smp_valid && smp_trigger[lane];

    always_ff @(posedge clk) begin
      if (!rst_n) outstanding <= '0;
      else outstanding <= outstanding + 8'(taken) - 8'(pk_valid[lane]);
    end

    // A capture ends l <= 96 samples of its channel after the trigger, and its result
    // leaves within 17 ticks plus the five results the queue can hold ahead of it
    logic [7:0] since   [4];
    logic [5:0] quiet;
    logic       all_old;

    assign all_old = since[0] > 8'(MAX_SPAN) && since[1] > 8'(MAX_SPAN) &&
        since[2] > 8'(MAX_SPAN) && since[3] > 8'(MAX_SPAN);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int channel = 0; channel < 4; channel++) since[channel] <= '1;
        quiet <= '0;
      end else begin
        if (smp_valid) begin
          if (taken) since[smp_slot] <= '0;
          else if (since[smp_slot] != '1) since[smp_slot] <= since[smp_slot] + 8'd1;
        end
        if (!all_old || taken) quiet <= '0;
        else if (quiet != '1) quiet <= quiet + 6'd1;
      end
    end

    results_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(quiet) >= DRAIN_TICKS |-> outstanding == 0)
    else $error("shaper: lane %0d lost a result (%0d outstanding)", lane, outstanding);

    no_result_without_trigger :
    assert property (@(posedge clk) disable iff (!rst_n)
        pk_valid[lane] |-> outstanding != 0 || taken)
    else $error("shaper: lane %0d produced a result without a trigger", lane);

    results_keep_up :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= MAX_OUTSTANDING)
    else $error("shaper: lane %0d holds %0d triggers without a result", lane, outstanding);

    queue_never_overflows :
    assert property (@(posedge clk) disable iff (!rst_n) queue_push[lane] |-> queue_ready[lane])
    else $error("shaper: lane %0d result queue overflowed", lane);

    result_channel_in_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        pk_valid[lane] |-> pk_channel[4*lane+2+:2] == 2'(lane))
    else $error("shaper: lane %0d result names a channel of another lane", lane);

    pileup_height_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        pk_valid[lane] && pk_pileup[lane] |-> pk_height[16*lane+:16] == 16'd0)
    else $error("shaper: lane %0d pile-up result with a height", lane);
  end

  // ---- Running state forwarding ---------------------------------------------

  // The age, p and q used by an update must equal what the store holds by then
  for (genvar lane = 0; lane < 4; lane++) begin : g_read
    p_read_current :
    assert property (@(posedge clk) disable iff (!rst_n) p_read_match[lane])
    else $error("shaper: lane %0d updates p or the age from a stale value", lane);

    q_read_current :
    assert property (@(posedge clk) disable iff (!rst_n) q_read_match[lane])
    else $error("shaper: lane %0d updates q from a stale value", lane);
  end

  // ---- Configuration and log -----------------------------------------------

  ready_only_for_own_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_ready |-> cfg_wr_table == 4'd1 && init_done)
  else $error("shaper: cfg_wr_ready for another table or before init");

  log_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_log_valid && !m_log_ready |=> m_log_valid && $stable(
      m_log_data
  ))
  else $error("shaper: log entry dropped or changed while waiting");

  drop_follows_loss :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && log_drop_pulse |->
      fn_uncorrectable != 0 || $past(
      log_drop_pulse
  ))
  else $error("shaper: log drop without a lost entry");

  init_done_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("shaper: init_done fell without reset");

endmodule
