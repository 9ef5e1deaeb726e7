// ============================================================================
// brn_sel_checker.sv : rail-off bound and supervisor invariants
// ============================================================================

module brn_sel_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        sense_strobe,
    input logic [ 1:0] sense_rail,
    input logic [11:0] sense_data,
    input logic [ 3:0] rail_en_req,
    input logic [15:0] chan_en_req,
    input logic [47:0] rail_delta,
    input logic [63:0] rail_chmask,
    input logic [11:0] rail_tol,
    input logic [ 3:0] rail_en,
    input logic [15:0] chan_en,
    input logic [15:0] latchup_mask,
    input logic [31:0] rail_status,
    input logic        rail_dead_pulse,
    input logic        m_log_valid,
    input logic        m_log_ready,
    input logic [31:0] m_log_data,
    // Voted rail state: state, masked flag, baseline, outstanding steps, over count
    input logic [11:0] state,
    input logic [ 3:0] masked,
    input logic [47:0] baseline,
    input logic [55:0] outstanding,
    input logic [ 7:0] over_count
);

  localparam logic [2:0] ST_SETTLE = 3'd1;
  localparam logic [2:0] ST_ACQUIRE = 3'd2;
  localparam logic [2:0] ST_ON = 3'd3;
  localparam logic [2:0] ST_HOLDOFF = 3'd4;
  localparam logic [2:0] ST_DEAD = 3'd5;
  localparam logic [3:0] RAIL_OFF_LIMIT = 4'd4;

  // ---- Sample as judged, one tick after its strobe --------------------------

  logic        judge_valid;
  logic [ 1:0] judge_rail;
  logic [11:0] judge_data;

  always_ff @(posedge clk) begin
    judge_valid <= rst_n && sense_strobe;
    judge_rail  <= sense_rail;
    judge_data  <= sense_data;
  end

  // rst_n of the three ticks before, newest in bit 0. A $past value is taken only when
  // no reset edge lies between its tick and this one.
  logic [2:0] past_valid;

  always_ff @(posedge clk) past_valid <= {past_valid[1:0], rst_n};

  // ---- Over-threshold count and rail-off timer per rail ---------------------

  logic [3:0] over_now;
  logic [3:0] supervising;
  logic [1:0] count       [4];
  logic       armed       [4];
  logic [3:0] age         [4];

  for (genvar r = 0; r < 4; r++) begin : g_rail
    wire [2:0] rail_state = state[3*r+:3];
    wire signed [17:0] base = {6'd0, baseline[12*r+:12]};
    wire signed [17:0] steps = {{4{outstanding[14*r+13]}}, outstanding[14*r+:14]};
    wire signed [17:0] limit_masked = base + steps + $signed(
        {6'd0, rail_tol}
    ) + $signed(
        {6'd0, rail_delta[12*r+:12]}
    );
    wire signed [17:0] limit_on = base + $signed({6'd0, rail_delta[12*r+:12]});
    wire masked_mode = rail_state == ST_SETTLE || rail_state == ST_ACQUIRE ||
        (rail_state == ST_ON && masked[r]);
    wire signed [17:0] sample = {6'd0, judge_data};

    assign supervising[r] = rail_state == ST_SETTLE || rail_state == ST_ACQUIRE ||
        rail_state == ST_ON;
    assign over_now[r] = judge_valid && judge_rail == r && supervising[r] &&
        (masked_mode ? sample > limit_masked : sample > limit_on);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[r] <= 2'd0;
        armed[r] <= 1'b0;
        age[r]   <= 4'd0;
      end else begin
        if (!supervising[r]) count[r] <= 2'd0;
        else if (judge_valid && judge_rail == r) count[r] <= over_now[r] ? count[r] + 2'd1 : 2'd0;
        if (over_now[r] && count[r] == 2'd2 && rail_en_req[r]) begin
          count[r] <= 2'd0;
          armed[r] <= 1'b1;
          age[r]   <= 4'd2;
        end else if (armed[r]) begin
          if (!rail_en[r]) armed[r] <= 1'b0;
          else age[r] <= age[r] + 4'd1;
        end
      end
    end

    // Rail off at most four ticks after the strobe of the third sample
    a_rail_off_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (over_now[r] && count[r] == 2'd2 && rail_en_req[r]) |-> ##[1:3] !rail_en[r]);

    a_rail_off_timer :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(armed[r] && age[r] >= RAIL_OFF_LIMIT && rail_en[r]));

    a_over_count_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      past_valid[0] && supervising[r] |-> count[r] == over_count[2*r+:2]);

    a_rail_en_states :
    assert property (@(posedge clk) disable iff (!rst_n) rail_en[r] |-> supervising[r]);

    a_rail_en_request :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid[0] && rail_en[r] |-> $past(
        rail_en_req[r]
    ));

    a_status_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      rail_status[4*r+:4] == {1'b0, rail_state} && rail_status[16+r] == (rail_state == ST_DEAD));

    a_holdoff_off :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rail_state == ST_HOLDOFF || rail_state == ST_DEAD) |-> !rail_en[r]);
  end

  // ---- Outputs ---------------------------------------------------------------

  // The latch-up mask takes RAIL_CHMASK of the tick before
  logic [63:0] chmask_seen;
  logic [15:0] dead_channels;

  always_ff @(posedge clk) begin
    if (!rst_n) chmask_seen <= 64'd0;
    else chmask_seen <= rail_chmask;
  end

  always_comb begin
    dead_channels = 16'd0;
    for (int r = 0; r < 4; r++) begin
      if (state[3*r+:3] == ST_DEAD) dead_channels |= chmask_seen[16*r+:16];
    end
  end

  a_latchup_mask :
  assert property (@(posedge clk) disable iff (!rst_n) latchup_mask == dead_channels);

  a_status_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    rail_status[31:20] == 12'd0 && rail_status[15] == 1'b0 && rail_status[11] == 1'b0 &&
    rail_status[7] == 1'b0 && rail_status[3] == 1'b0);

  a_dead_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rail_dead_pulse |-> |rail_status[19:16]);

  a_chan_en_latency :
  assert property (@(posedge clk) disable iff (!rst_n) &past_valid |-> chan_en == $past(
      chan_en_req, 3
  ));

  // ---- Log handshake ---------------------------------------------------------

  a_log_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_log_valid && !m_log_ready |=> m_log_valid && $stable(
      m_log_data
  ));

  a_log_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_log_valid |-> m_log_data[31:24] inside {8'h05, 8'h20, 8'h21, 8'h22, 8'h23, 8'h24});

  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !m_log_valid && rail_en == 4'd0);

endmodule
