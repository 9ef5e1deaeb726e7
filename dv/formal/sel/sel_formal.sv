// ============================================================================
// sel_formal.sv : rail-off bound proof harness for the supervisor
// ============================================================================

module sel_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         sense_strobe,
    input logic [  1:0] sense_rail,
    input logic [ 11:0] sense_data,
    input logic [  3:0] rail_en_req,
    input logic [ 15:0] chan_en_req,
    input logic [ 47:0] rail_delta,
    input logic [ 47:0] rail_on_step,
    input logic [ 63:0] rail_chmask,
    input logic [191:0] chan_step,
    input logic [ 11:0] rail_tol,
    input logic [  6:0] rail_holdoff_ms,
    input logic [ 11:0] rail_settle,
    input logic [ 11:0] rail_mask_time,
    input logic [  7:0] rail_window,
    input logic [  3:0] rail_base_shift,
    input logic         cmd_clear_valid,
    input logic         cmd_notice_valid,
    input logic [  1:0] cmd_rail,
    input logic [ 11:0] cmd_value,
    input logic         second_tick,
    input logic         m_log_ready
);

  localparam logic [2:0] ST_SETTLE = 3'd1;
  localparam logic [2:0] ST_ACQUIRE = 3'd2;
  localparam logic [2:0] ST_ON = 3'd3;
  localparam logic [3:0] RAIL_OFF_LIMIT = 4'd4;

  logic [ 3:0] rail_en;
  logic [15:0] chan_en;
  logic [15:0] latchup_mask;
  logic [31:0] rail_status;
  logic        rail_dead_pulse;
  logic        m_log_valid;
  logic [31:0] m_log_data;
  logic        log_drop_pulse;
  logic [47:0] rail_current;
  logic [47:0] rail_baseline;
  logic [31:0] rail_trips;

  brn_sel u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sense_strobe    (sense_strobe),
      .sense_rail      (sense_rail),
      .sense_data      (sense_data),
      .rail_en_req     (rail_en_req),
      .chan_en_req     (chan_en_req),
      .rail_delta      (rail_delta),
      .rail_on_step    (rail_on_step),
      .rail_chmask     (rail_chmask),
      .chan_step       (chan_step),
      .rail_tol        (rail_tol),
      .rail_holdoff_ms (rail_holdoff_ms),
      .rail_settle     (rail_settle),
      .rail_mask_time  (rail_mask_time),
      .rail_window     (rail_window),
      .rail_base_shift (rail_base_shift),
      .cmd_clear_valid (cmd_clear_valid),
      .cmd_notice_valid(cmd_notice_valid),
      .cmd_rail        (cmd_rail),
      .cmd_value       (cmd_value),
      .second_tick     (second_tick),
      .rail_en         (rail_en),
      .chan_en         (chan_en),
      .latchup_mask    (latchup_mask),
      .rail_status     (rail_status),
      .rail_dead_pulse (rail_dead_pulse),
      .m_log_valid     (m_log_valid),
      .m_log_ready     (m_log_ready),
      .m_log_data      (m_log_data),
      .log_drop_pulse  (log_drop_pulse),
      .rail_current    (rail_current),
      .rail_baseline   (rail_baseline),
      .rail_trips      (rail_trips)
  );

  // ---- Reset in the first cycle ----------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ---- Sample as judged, one tick after its strobe --------------------------

  logic        judge_valid = 1'b0;
  logic [ 1:0] judge_rail = 2'd0;
  logic [11:0] judge_data = 12'd0;
  logic        reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    judge_valid <= rst_n && sense_strobe;
    judge_rail  <= sense_rail;
    judge_data  <= sense_data;
    reset_seen  <= rst_n;
  end

  // ---- Over-threshold count and rail-off timer per rail ---------------------

  logic [ 2:0] rail_state [4];
  logic        rail_masked[4];
  logic [11:0] baseline   [4];
  logic [13:0] outstanding[4];
  logic [ 1:0] over_q     [4];

  assign rail_state[0]  = u_dut.g_rail[0].u_rail.state_q;
  assign rail_state[1]  = u_dut.g_rail[1].u_rail.state_q;
  assign rail_state[2]  = u_dut.g_rail[2].u_rail.state_q;
  assign rail_state[3]  = u_dut.g_rail[3].u_rail.state_q;
  assign rail_masked[0] = u_dut.g_rail[0].u_rail.masked_q;
  assign rail_masked[1] = u_dut.g_rail[1].u_rail.masked_q;
  assign rail_masked[2] = u_dut.g_rail[2].u_rail.masked_q;
  assign rail_masked[3] = u_dut.g_rail[3].u_rail.masked_q;
  assign baseline[0]    = u_dut.g_rail[0].u_rail.baseline;
  assign baseline[1]    = u_dut.g_rail[1].u_rail.baseline;
  assign baseline[2]    = u_dut.g_rail[2].u_rail.baseline;
  assign baseline[3]    = u_dut.g_rail[3].u_rail.baseline;
  assign outstanding[0] = u_dut.g_rail[0].u_rail.outstanding_q;
  assign outstanding[1] = u_dut.g_rail[1].u_rail.outstanding_q;
  assign outstanding[2] = u_dut.g_rail[2].u_rail.outstanding_q;
  assign outstanding[3] = u_dut.g_rail[3].u_rail.outstanding_q;
  assign over_q[0]      = u_dut.g_rail[0].u_rail.over_q;
  assign over_q[1]      = u_dut.g_rail[1].u_rail.over_q;
  assign over_q[2]      = u_dut.g_rail[2].u_rail.over_q;
  assign over_q[3]      = u_dut.g_rail[3].u_rail.over_q;

  for (genvar r = 0; r < 4; r++) begin : g_rail
    logic [1:0] count = 2'd0;
    logic armed = 1'b0;
    logic [3:0] age = 4'd0;

    wire signed [17:0] base = {6'd0, baseline[r]};
    wire signed [17:0] steps = {{4{outstanding[r][13]}}, outstanding[r]};
    wire signed [17:0] limit_masked = base + steps + $signed(
        {6'd0, rail_tol}
    ) + $signed(
        {6'd0, rail_delta[12*r+:12]}
    );
    wire signed [17:0] limit_on = base + $signed({6'd0, rail_delta[12*r+:12]});
    wire masked_mode = rail_state[r] == ST_SETTLE || rail_state[r] == ST_ACQUIRE ||
        (rail_state[r] == ST_ON && rail_masked[r]);
    wire supervising = rail_state[r] == ST_SETTLE || rail_state[r] == ST_ACQUIRE ||
        rail_state[r] == ST_ON;
    wire signed [17:0] sample = {6'd0, judge_data};
    wire over_now = judge_valid && judge_rail == r && supervising &&
        (masked_mode ? sample > limit_masked : sample > limit_on);
    wire third = over_now && count == 2'd2;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count <= 2'd0;
        armed <= 1'b0;
        age   <= 4'd0;
      end else begin
        if (!supervising) count <= 2'd0;
        else if (judge_valid && judge_rail == r) count <= over_now ? count + 2'd1 : 2'd0;
        if (third) begin
          count <= 2'd0;
          armed <= 1'b1;
          age   <= 4'd2;
        end else if (armed) begin
          if (!rail_en[r]) armed <= 1'b0;
          else age <= age + 4'd1;
        end
      end
    end

    // Rail enable low at most four ticks after the strobe of the third sample
    always_comb begin
      if (rst_n) assert (!(armed && age >= RAIL_OFF_LIMIT && rail_en[r]));
    end

    // Helper for induction: the count matches the rail's own over count
    always_comb begin
      if (rst_n && reset_seen && supervising) assert (count == over_q[r]);
    end

    always_comb begin
      if (rst_n && reset_seen && !supervising) assert (over_q[r] == 2'd0);
    end
  end

endmodule
