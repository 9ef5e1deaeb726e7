// ============================================================================
// brn_cover_sel.sv : cover points of the rail state transitions
// ============================================================================

module brn_cover_sel (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] state,
    input logic [ 3:0] rail_en_req,
    input logic [ 3:0] trip_pulse,
    input logic [ 3:0] acquire_fail_pulse
);

  localparam logic [2:0] ST_OFF = 3'd0;
  localparam logic [2:0] ST_SETTLE = 3'd1;
  localparam logic [2:0] ST_ACQUIRE = 3'd2;
  localparam logic [2:0] ST_ON = 3'd3;
  localparam logic [2:0] ST_HOLDOFF = 3'd4;
  localparam logic [2:0] ST_DEAD = 3'd5;

  // ---- State of the tick before ---------------------------------------------

  logic [11:0] state_before;
  logic        running;

  always_ff @(posedge clk) begin
    state_before <= state;
    running      <= rst_n;
  end

  function automatic logic moved(input logic [11:0] earlier, input logic [11:0] later,
                                 input logic [2:0] from, input logic [2:0] to);
    moved = 1'b0;
    for (int rail = 0; rail < 4; rail++) begin
      if (earlier[3*rail+:3] == from && later[3*rail+:3] == to) moved = 1'b1;
    end
  endfunction

  function automatic logic left_live(input logic [11:0] earlier, input logic [11:0] later,
                                     input logic [2:0] to);
    left_live = moved(earlier, later, ST_SETTLE, to) || moved(earlier, later, ST_ACQUIRE, to) ||
        moved(earlier, later, ST_ON, to);
  endfunction

  wire judged = running && rst_n;
  wire off_to_settle = moved(state_before, state, ST_OFF, ST_SETTLE);
  wire settle_to_acquire = moved(state_before, state, ST_SETTLE, ST_ACQUIRE);
  wire acquire_to_on = moved(state_before, state, ST_ACQUIRE, ST_ON);
  wire on_to_acquire = moved(state_before, state, ST_ON, ST_ACQUIRE);
  wire live_to_holdoff = left_live(state_before, state, ST_HOLDOFF);
  wire live_to_dead = left_live(state_before, state, ST_DEAD);
  wire live_to_off = left_live(state_before, state, ST_OFF);
  wire holdoff_to_settle = moved(state_before, state, ST_HOLDOFF, ST_SETTLE);
  wire holdoff_to_off = moved(state_before, state, ST_HOLDOFF, ST_OFF);
  wire dead_to_off = moved(state_before, state, ST_DEAD, ST_OFF);
  wire illegal_to_off = moved(
      state_before, state, 3'd6, ST_OFF
  ) || moved(
      state_before, state, 3'd7, ST_OFF
  );

  // ---- Transitions of the rail state table ----------------------------------

  c_rail_off_to_settle :
  cover property (@(posedge clk) judged && off_to_settle);
  c_rail_settle_to_acquire :
  cover property (@(posedge clk) judged && settle_to_acquire);
  c_rail_acquire_to_on :
  cover property (@(posedge clk) judged && acquire_to_on);
  c_rail_mask_end_to_acquire :
  cover property (@(posedge clk) judged && on_to_acquire);
  c_rail_trip_to_holdoff :
  cover property (@(posedge clk) judged && live_to_holdoff);
  c_rail_trip_to_dead :
  cover property (@(posedge clk) judged && live_to_dead);
  c_rail_request_low_to_off :
  cover property (@(posedge clk) judged && live_to_off);
  c_rail_holdoff_to_settle :
  cover property (@(posedge clk) judged && holdoff_to_settle);
  c_rail_holdoff_to_off :
  cover property (@(posedge clk) judged && holdoff_to_off);
  c_rail_dead_to_off :
  cover property (@(posedge clk) judged && dead_to_off);
  c_rail_illegal_to_off :
  cover property (@(posedge clk) judged && illegal_to_off);

  // ---- Causes of a trip -----------------------------------------------------

  c_rail_trip_over_threshold :
  cover property (@(posedge clk) rst_n && |trip_pulse);
  c_rail_trip_acquire_refused :
  cover property (@(posedge clk) rst_n && |acquire_fail_pulse);

  // ---- RAIL_EN cleared in the tick of a trip ----------------------------------

  c_rail_en_clear_meets_trip :
  cover property (@(posedge clk) rst_n && |(trip_pulse & ~rail_en_req));

endmodule
