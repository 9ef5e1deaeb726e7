// ============================================================================
// brn_ingress_checker.sv : assertions on the ingress outputs
// ============================================================================

module brn_ingress_checker #(
    parameter int LATENCY = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        adc_frame,
    input logic [31:0] local_tick,
    input logic        cur_bank,
    input logic        cur_parity,
    input logic        processing_en,
    input logic [ 3:0] cfg_wr_table,
    input logic        cfg_wr_ready,
    input logic        smp_valid,
    input logic [ 1:0] smp_slot,
    input logic [ 3:0] smp_trigger,
    input logic [33:0] smp_tag,
    input logic [ 3:0] trig_valid,
    input logic [ 1:0] trig_slot,
    input logic [33:0] trig_tag,
    input logic        m_log_valid,
    input logic        m_log_ready,
    input logic [31:0] m_log_data,
    input logic        log_drop_pulse,
    input logic [ 2:0] fn_uncorrectable,
    input logic        init_done
);

  // rst_n of the LATENCY ticks before, newest in bit 0. A $past value is taken only
  // when no reset edge lies between its tick and this one.
  logic [LATENCY-1:0] past_valid;

  always_ff @(posedge clk) past_valid <= {past_valid[LATENCY-2:0], rst_n};

  // ---- Sample stream -------------------------------------------------------

  trigger_link_matches_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_valid == smp_trigger && (|trig_valid -> trig_slot == smp_slot && trig_tag == smp_tag))
  else $error("ingress: trig_* differ from the sample link");

  trigger_only_on_valid_sample :
  assert property (@(posedge clk) disable iff (!rst_n) |smp_trigger |-> smp_valid)
  else $error("ingress: trigger without a valid sample");

  // Without the reset guard, as in the proof of the tag rule, which lets rst_n fall in
  // any tick. The sample link is empty for LATENCY ticks after a reset edge.
  tag_of_port_tick :
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid |-> smp_tag == {$past(
      cur_bank, LATENCY
  ), $past(
      cur_parity, LATENCY
  ), $past(
      local_tick, LATENCY
  )})
  else $error("ingress: tag is not the one of the port tick");

  slot_follows_counter :
  assert property (@(posedge clk) disable iff (!rst_n) &past_valid && smp_valid && $past(
      smp_valid
  ) |-> smp_slot == ($past(
      adc_frame, LATENCY
  ) ? 2'd0 : $past(
      smp_slot
  ) + 2'd1))
  else $error("ingress: slot does not follow the frame marker");

  no_trigger_before_activation :
  assert property (@(posedge clk) disable iff (!rst_n) &past_valid && |smp_trigger |-> $past(
      processing_en, LATENCY
  ))
  else $error("ingress: trigger while processing was off");

  // ---- Configuration and log -----------------------------------------------

  ready_only_for_own_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_ready |-> cfg_wr_table == 4'd0 && init_done)
  else $error("ingress: cfg_wr_ready for another table or before init");

  log_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_log_valid && !m_log_ready |=> m_log_valid && $stable(
      m_log_data
  ))
  else $error("ingress: log entry dropped or changed while waiting");

  drop_follows_loss :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid[0] && log_drop_pulse |->
      fn_uncorrectable != 0 || $past(
      log_drop_pulse
  ))
  else $error("ingress: log drop without a lost entry");

  init_done_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("ingress: init_done fell without reset");

endmodule
