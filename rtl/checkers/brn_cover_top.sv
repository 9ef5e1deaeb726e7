// ============================================================================
// brn_cover_top.sv : cover points of corner cases and memory errors
// ============================================================================

module brn_cover_top (
    input logic         clk,
    input logic         rst_n,
    input logic [ 31:0] local_tick,
    input logic         processing_en,
    input logic         boundary_pulse,
    input logic         evt_valid,
    input logic         bnn_busy,
    input logic         weight_ue_pulse,
    input logic         classifier_paused,
    input logic         swap_pending,
    input logic [  3:0] trip_pulse,
    input logic         rail_dead_pulse,
    input logic         swap_set_valid,
    input logic         activate_ready,
    input logic         reload_req_valid,
    input logic         reload_req_ready,
    input logic [  4:0] reload_req_region,
    input logic         cnt_valid,
    input logic         cnt_ready,
    input logic [ 63:0] cnt_invalid,
    input logic [ 32:0] mem_fn_corrected,
    input logic [ 32:0] mem_fn_uncorrectable,
    input logic [  8:0] log_valid,
    input logic [  8:0] log_ready,
    input logic [287:0] log_data
);

  localparam logic [7:0] EV_PPS_JUMP = 8'h01;
  localparam logic [7:0] EV_COUNTER_UE = 8'h30;
  localparam logic [7:0] EV_WEIGHT_UE = 8'h40;
  localparam logic [7:0] EV_TABLE_UE = 8'h41;
  localparam logic [7:0] EV_QUEUE_UE = 8'h42;
  localparam logic [7:0] EV_SCRUB_CE = 8'h50;
  localparam logic [7:0] EV_SCRUB_UE = 8'h51;

  function automatic logic logged(input logic [8:0] valid, input logic [8:0] ready,
                                  input logic [287:0] data, input logic [7:0] code);
    logged = 1'b0;
    for (int source = 0; source < 9; source++) begin
      if (valid[source] && ready[source] && data[32*source+24+:8] == code) logged = 1'b1;
    end
  endfunction

  // Values of the tick before count only when no reset edge lies between the two ticks
  logic [31:0] tick_earlier;
  logic        swap_set_earlier;
  logic        past_valid;

  always_ff @(posedge clk) begin
    tick_earlier     <= local_tick;
    swap_set_earlier <= swap_set_valid;
    past_valid       <= rst_n;
  end

  // ---- Corner cases of the requirements ---------------------------------------

  c_latchup_during_swap :
  cover property (@(posedge clk) rst_n && |trip_pulse && swap_pending);
  c_weight_ue_mid_event :
  cover property (@(posedge clk) rst_n && weight_ue_pulse && bnn_busy);
  c_boundary_in_burst :
  cover property (@(posedge clk) rst_n && boundary_pulse && evt_valid && bnn_busy);
  c_rail_dead_while_counting :
  cover property (@(posedge clk) rst_n && rail_dead_pulse && processing_en);
  c_pps_jump_logged :
  cover property (@(posedge clk) rst_n && logged(log_valid, log_ready, log_data, EV_PPS_JUMP));
  c_local_tick_rollover :
  cover property (@(posedge clk) rst_n && past_valid && tick_earlier == 32'hFFFF_FFFF && local_tick == 32'd0);

  // ---- Meetings across units --------------------------------------------------

  // A boundary is decided in the tick before boundary_pulse, and activate_ready marks
  // a forced one, so the set pulse is taken from the decision tick.
  c_boundary_takes_swap :
  cover property (@(posedge clk) rst_n && past_valid && boundary_pulse && !activate_ready && swap_set_earlier);

  // ---- Memory-error actions ---------------------------------------------------

  c_functional_read_corrected :
  cover property (@(posedge clk) rst_n && |mem_fn_corrected);
  c_functional_read_uncorrectable :
  cover property (@(posedge clk) rst_n && |mem_fn_uncorrectable);
  c_counter_ue_logged :
  cover property (@(posedge clk) rst_n && logged(log_valid, log_ready, log_data, EV_COUNTER_UE));
  c_counter_sent_invalid :
  cover property (@(posedge clk) rst_n && cnt_valid && cnt_ready && |cnt_invalid);
  c_weight_ue_logged :
  cover property (@(posedge clk) rst_n && logged(log_valid, log_ready, log_data, EV_WEIGHT_UE));
  c_classifier_paused :
  cover property (@(posedge clk) rst_n && classifier_paused);
  c_network_region_reload :
  cover property (@(posedge clk) rst_n && reload_req_valid && reload_req_ready && reload_req_region != 5'd0);
  c_table_ue_logged :
  cover property (@(posedge clk) rst_n && logged(log_valid, log_ready, log_data, EV_TABLE_UE));
  c_parameter_region_reload :
  cover property (@(posedge clk) rst_n && reload_req_valid && reload_req_ready && reload_req_region == 5'd0);
  c_queue_ue_logged :
  cover property (@(posedge clk) rst_n && logged(log_valid, log_ready, log_data, EV_QUEUE_UE));
  c_scrub_ce_logged :
  cover property (@(posedge clk) rst_n && logged(log_valid, log_ready, log_data, EV_SCRUB_CE));
  c_scrub_ue_logged :
  cover property (@(posedge clk) rst_n && logged(log_valid, log_ready, log_data, EV_SCRUB_UE));

endmodule
