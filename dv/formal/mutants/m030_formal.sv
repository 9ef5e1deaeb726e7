// ============================================================================
// m030_formal.sv : rail against its M030 mutant, from any state
// ============================================================================

`include "brn_defs.vh"

module m030_formal (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sample_valid,
    input logic [`BRN_SENSE_W-1:0] sample_data,
    input logic                    rail_en_req,
    input logic [`BRN_SENSE_W-1:0] rail_delta,
    input logic [`BRN_SENSE_W-1:0] rail_on_step,
    input logic [`BRN_SENSE_W-1:0] rail_tol,
    input logic [             6:0] rail_holdoff_ms,
    input logic [            11:0] rail_settle,
    input logic [            11:0] rail_mask_time,
    input logic [             7:0] rail_window,
    input logic [             3:0] rail_base_shift,
    input logic                    step_valid,
    input logic [            18:0] step_value,
    input logic                    clear_valid,
    input logic                    second_tick
);

  localparam int OUTPUT_W = 1 + 3 + 6 + `BRN_SENSE_W;

  logic [OUTPUT_W-1:0] gold_out;
  logic [OUTPUT_W-1:0] mutant_out;

  brn_sel_rail u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .sample_valid      (sample_valid),
      .sample_data       (sample_data),
      .rail_en_req       (rail_en_req),
      .rail_delta        (rail_delta),
      .rail_on_step      (rail_on_step),
      .rail_tol          (rail_tol),
      .rail_holdoff_ms   (rail_holdoff_ms),
      .rail_settle       (rail_settle),
      .rail_mask_time    (rail_mask_time),
      .rail_window       (rail_window),
      .rail_base_shift   (rail_base_shift),
      .step_valid        (step_valid),
      .step_value        (step_value),
      .clear_valid       (clear_valid),
      .second_tick       (second_tick),
      .rail_en           (gold_out[0]),
      .state             (gold_out[3:1]),
      .trip_pulse        (gold_out[4]),
      .acquire_fail_pulse(gold_out[5]),
      .acquire_mean      (gold_out[OUTPUT_W-1:10]),
      .perm_off_pulse    (gold_out[6]),
      .repower_pulse     (gold_out[7]),
      .cleared_pulse     (gold_out[8]),
      .recover_pulse     (gold_out[9])
  );

  brn_sel_rail_mutant u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .sample_valid      (sample_valid),
      .sample_data       (sample_data),
      .rail_en_req       (rail_en_req),
      .rail_delta        (rail_delta),
      .rail_on_step      (rail_on_step),
      .rail_tol          (rail_tol),
      .rail_holdoff_ms   (rail_holdoff_ms),
      .rail_settle       (rail_settle),
      .rail_mask_time    (rail_mask_time),
      .rail_window       (rail_window),
      .rail_base_shift   (rail_base_shift),
      .step_valid        (step_valid),
      .step_value        (step_value),
      .clear_valid       (clear_valid),
      .second_tick       (second_tick),
      .rail_en           (mutant_out[0]),
      .state             (mutant_out[3:1]),
      .trip_pulse        (mutant_out[4]),
      .acquire_fail_pulse(mutant_out[5]),
      .acquire_mean      (mutant_out[OUTPUT_W-1:10]),
      .perm_off_pulse    (mutant_out[6]),
      .repower_pulse     (mutant_out[7]),
      .cleared_pulse     (mutant_out[8]),
      .recover_pulse     (mutant_out[9])
  );

  // ---- Start state -----------------------------------------------------------

  // Both rails start from the same arbitrary state, illegal states included, so the
  // proof covers recovery from an upset as well as from reset.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (u_gold.u_state.copy_a_reg == u_mutant.u_state.copy_a_reg);
      assume (u_gold.u_state.copy_b_reg == u_mutant.u_state.copy_b_reg);
      assume (u_gold.u_state.copy_c_reg == u_mutant.u_state.copy_c_reg);
    end
  end

  // ---- Equivalence -----------------------------------------------------------

  always_comb begin
    assert (gold_out == mutant_out);
  end

  // The mask flag alone may differ, and only while the rail is off
  always_comb begin
    if (started) begin
      assert (u_gold.rail_en_q == u_mutant.rail_en_q);
      assert (u_gold.state_q == u_mutant.state_q);
      assert (u_gold.over_q == u_mutant.over_q);
      assert (u_gold.baseline_acc_q == u_mutant.baseline_acc_q);
      assert (u_gold.outstanding_q == u_mutant.outstanding_q);
      assert (u_gold.hold_q == u_mutant.hold_q);
      assert (u_gold.acq_count_q == u_mutant.acq_count_q);
      assert (u_gold.acq_sum_q == u_mutant.acq_sum_q);
      assert (u_gold.holdoff_q == u_mutant.holdoff_q);
      assert (u_gold.age_new_q == u_mutant.age_new_q);
      assert (u_gold.age_old_q == u_mutant.age_old_q);
      if (u_gold.masked_q != u_mutant.masked_q) assert (u_gold.state_q == 3'd0);
    end
  end

endmodule
