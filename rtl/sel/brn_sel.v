// ============================================================================
// brn_sel.v : latch-up supervisor of the four front-end rails
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct

module brn_sel (
    input  wire                                        clk,
    input  wire                                        rst_n,
    // Current sense
    input  wire                                        sense_strobe,
    input  wire [                     `BRN_RAIL_W-1:0] sense_rail,
    input  wire [                    `BRN_SENSE_W-1:0] sense_data,
    // Registers
    input  wire [                  `BRN_NUM_RAILS-1:0] rail_en_req,
    input  wire [               `BRN_NUM_CHANNELS-1:0] chan_en_req,
    input  wire [     `BRN_NUM_RAILS*`BRN_SENSE_W-1:0] rail_delta,
    input  wire [     `BRN_NUM_RAILS*`BRN_SENSE_W-1:0] rail_on_step,
    input  wire [`BRN_NUM_RAILS*`BRN_NUM_CHANNELS-1:0] rail_chmask,
    input  wire [  `BRN_NUM_CHANNELS*`BRN_SENSE_W-1:0] chan_step,
    input  wire [                    `BRN_SENSE_W-1:0] rail_tol,
    input  wire [                                 6:0] rail_holdoff_ms,
    input  wire [                                11:0] rail_settle,
    input  wire [                                11:0] rail_mask_time,
    input  wire [                                 7:0] rail_window,
    input  wire [                                 3:0] rail_base_shift,
    // Commands and time
    input  wire                                        cmd_clear_valid,
    input  wire                                        cmd_notice_valid,
    input  wire [                     `BRN_RAIL_W-1:0] cmd_rail,
    input  wire [                    `BRN_SENSE_W-1:0] cmd_value,
    input  wire                                        second_tick,
    // Front end and status
    output wire [                  `BRN_NUM_RAILS-1:0] rail_en,
    output wire [               `BRN_NUM_CHANNELS-1:0] chan_en,
    output wire [               `BRN_NUM_CHANNELS-1:0] latchup_mask,
    output wire [                                31:0] rail_status,
    output wire                                        rail_dead_pulse,
    // Event log
    output wire                                        m_log_valid,
    input  wire                                        m_log_ready,
    output wire [                `BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                                        log_drop_pulse,
    output wire [     `BRN_NUM_RAILS*`BRN_SENSE_W-1:0] rail_current,
    output wire [     `BRN_NUM_RAILS*`BRN_SENSE_W-1:0] rail_baseline,
    output wire [                `BRN_NUM_RAILS*8-1:0] rail_trips
);

  localparam NUM_RAILS = `BRN_NUM_RAILS;
  localparam NUM_CHANNELS = `BRN_NUM_CHANNELS;
  localparam SENSE_W = `BRN_SENSE_W;
  localparam RAIL_W = `BRN_RAIL_W;
  localparam STEP_W = 19;
  localparam [2:0] ST_DEAD = 3'd5;

  // ---- Sample register -------------------------------------------------------

  wire               sample_valid_q;
  wire [ RAIL_W-1:0] sample_rail_q;
  wire [SENSE_W-1:0] sample_data_q;

  brn_tmr_reg #(
      .WIDTH      (1 + RAIL_W + SENSE_W),
      .RESET_VALUE({(1 + RAIL_W + SENSE_W) {1'b0}})
  ) u_sample (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({sense_strobe, sense_rail, sense_data}),
      .q       ({sample_valid_q, sample_rail_q, sample_data_q}),
      .mismatch()
  );

  // ---- Channel enables and expected steps -----------------------------------

  wire [       NUM_RAILS-1:0] chan_step_valid;
  wire [NUM_RAILS*STEP_W-1:0] chan_step_value;

  brn_sel_steps #(
      .STEP_W(STEP_W)
  ) u_steps (
      .clk        (clk),
      .rst_n      (rst_n),
      .chan_en_req(chan_en_req),
      .rail_chmask(rail_chmask),
      .chan_step  (chan_step),
      .chan_en    (chan_en),
      .step_valid (chan_step_valid),
      .step_value (chan_step_value)
  );

  // ---- Rails -----------------------------------------------------------------

  wire [NUM_RAILS-1:0] trip_pulse;
  wire [NUM_RAILS-1:0] acquire_fail_pulse;
  wire [NUM_RAILS-1:0] perm_off_pulse;
  wire [NUM_RAILS-1:0] repower_pulse;
  wire [NUM_RAILS-1:0] cleared_pulse;
  wire [NUM_RAILS-1:0] recover_pulse;
  wire [NUM_RAILS*SENSE_W-1:0] acquire_mean;
  wire [NUM_RAILS-1:0] dead;

  // trip_pulse marks the over-threshold cause alone, like its RAIL_TRIP entry. A refused
  // acquisition is a trip as well and is counted with it.
  wire [NUM_RAILS-1:0] any_trip_pulse = trip_pulse | acquire_fail_pulse;

  genvar rail;
  generate
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin : g_rail
      wire [2:0] state;
      wire notice = cmd_notice_valid && (cmd_rail == rail);
      wire [STEP_W-1:0] chan_part = chan_step_valid[rail] ?
          chan_step_value[STEP_W*rail+:STEP_W] : {STEP_W{1'b0}};
      wire [STEP_W-1:0] notice_part = notice ?
          {{(STEP_W - SENSE_W) {cmd_value[SENSE_W-1]}}, cmd_value} : {STEP_W{1'b0}};

      brn_sel_rail #(
          .STEP_W(STEP_W)
      ) u_rail (
          .clk               (clk),
          .rst_n             (rst_n),
          .sample_valid      (sample_valid_q && (sample_rail_q == rail)),
          .sample_data       (sample_data_q),
          .rail_en_req       (rail_en_req[rail]),
          .rail_delta        (rail_delta[SENSE_W*rail+:SENSE_W]),
          .rail_on_step      (rail_on_step[SENSE_W*rail+:SENSE_W]),
          .rail_tol          (rail_tol),
          .rail_holdoff_ms   (rail_holdoff_ms),
          .rail_settle       (rail_settle),
          .rail_mask_time    (rail_mask_time),
          .rail_window       (rail_window),
          .rail_base_shift   (rail_base_shift),
          .step_valid        (chan_step_valid[rail] || notice),
          .step_value        (chan_part + notice_part),
          .clear_valid       (cmd_clear_valid && (cmd_rail == rail)),
          .second_tick       (second_tick),
          .rail_en           (rail_en[rail]),
          .state             (state),
          .trip_pulse        (trip_pulse[rail]),
          .acquire_fail_pulse(acquire_fail_pulse[rail]),
          .acquire_mean      (acquire_mean[SENSE_W*rail+:SENSE_W]),
          .perm_off_pulse    (perm_off_pulse[rail]),
          .repower_pulse     (repower_pulse[rail]),
          .cleared_pulse     (cleared_pulse[rail]),
          .recover_pulse     (recover_pulse[rail]),
          .baseline          (rail_baseline[SENSE_W*rail+:SENSE_W])
      );

      // Housekeeping: last sample and trips since reset
      reg [SENSE_W-1:0] current_reg;

      always @(posedge clk) begin
        if (!rst_n) current_reg <= {SENSE_W{1'b0}};
        else if (sample_valid_q && (sample_rail_q == rail)) current_reg <= sample_data_q;
      end

      assign rail_current[SENSE_W*rail+:SENSE_W] = current_reg;

      wire [7:0] trips_q;

      brn_tmr_reg #(
          .WIDTH      (8),
          .RESET_VALUE(8'd0)
      ) u_trips (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (any_trip_pulse[rail] && trips_q != 8'hFF),
          .wdata   (trips_q + 8'd1),
          .q       (trips_q),
          .mismatch()
      );

      assign rail_trips[8*rail+:8] = trips_q;

      assign dead[rail] = state == ST_DEAD;
      assign rail_status[4*rail+:4] = {1'b0, state};
      assign rail_status[16+rail] = dead[rail];
    end
  endgenerate

  assign rail_status[31:16+NUM_RAILS] = {(16 - NUM_RAILS) {1'b0}};
  // ---- Latch-up mask ---------------------------------------------------------

  // The channel masks are registered before they form the latch-up mask, so that
  // no path runs from the rail_chmask input to a port. A RAIL_CHMASK write then
  // reaches the mask of a dead rail a tick later. Triplicated, because a flip would
  // unmask a channel of a dead rail.
  wire [NUM_RAILS*NUM_CHANNELS-1:0] chmask_q;

  brn_tmr_reg #(
      .WIDTH      (NUM_RAILS * NUM_CHANNELS),
      .RESET_VALUE({NUM_RAILS * NUM_CHANNELS{1'b0}})
  ) u_chmask (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (rail_chmask),
      .q       (chmask_q),
      .mismatch()
  );

  reg [NUM_CHANNELS-1:0] dead_channels;
  integer index;

  always @* begin
    dead_channels = {NUM_CHANNELS{1'b0}};
    for (index = 0; index < NUM_RAILS; index = index + 1) begin
      if (dead[index]) dead_channels = dead_channels | chmask_q[NUM_CHANNELS*index+:NUM_CHANNELS];
    end
  end

  assign latchup_mask = dead_channels;

  // ---- Dead pulse ------------------------------------------------------------

  brn_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_dead_pulse (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (|perm_off_pulse),
      .q       (rail_dead_pulse),
      .mismatch()
  );

  // ---- Event log -------------------------------------------------------------

  brn_sel_log u_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .recover_pulse     (recover_pulse),
      .trip_pulse        (trip_pulse),
      .acquire_fail_pulse(acquire_fail_pulse),
      .perm_off_pulse    (perm_off_pulse),
      .repower_pulse     (repower_pulse),
      .cleared_pulse     (cleared_pulse),
      .trip_sample       (sample_data_q),
      .acquire_mean      (acquire_mean),
      .m_log_valid       (m_log_valid),
      .m_log_ready       (m_log_ready),
      .m_log_data        (m_log_data),
      .log_drop_pulse    (log_drop_pulse)
  );

endmodule
