// ============================================================================
// brn_sel_log.v : pending rail events and the log output register
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct

module brn_sel_log (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [             `BRN_NUM_RAILS-1:0] recover_pulse,
    input  wire [             `BRN_NUM_RAILS-1:0] trip_pulse,
    input  wire [             `BRN_NUM_RAILS-1:0] acquire_fail_pulse,
    input  wire [             `BRN_NUM_RAILS-1:0] perm_off_pulse,
    input  wire [             `BRN_NUM_RAILS-1:0] repower_pulse,
    input  wire [             `BRN_NUM_RAILS-1:0] cleared_pulse,
    input  wire [               `BRN_SENSE_W-1:0] trip_sample,
    input  wire [`BRN_NUM_RAILS*`BRN_SENSE_W-1:0] acquire_mean,
    output wire                                   m_log_valid,
    input  wire                                   m_log_ready,
    output wire [           `BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                                   log_drop_pulse
);

  localparam NUM_RAILS = `BRN_NUM_RAILS;
  localparam SENSE_W = `BRN_SENSE_W;
  localparam ENTRY_W = `BRN_LOG_W_ENTRY;
  localparam NUM_KINDS = 6;
  localparam NUM_EVENTS = NUM_RAILS * NUM_KINDS;
  localparam ARG_W = NUM_RAILS * SENSE_W;
  localparam [7:0] UNIT_CODE = `BRN_LOG_SRC_SEL;
  localparam DROP_W = 6;

  // ---- Event kinds, in the order they are sent ------------------------------

  localparam KIND_RECOVER = 0;
  localparam KIND_TRIP = 1;
  localparam KIND_ACQUIRE_FAIL = 2;
  localparam KIND_PERM_OFF = 3;
  localparam KIND_REPOWER = 4;
  localparam KIND_CLEARED = 5;

  // ---- Triplicated pending events and output --------------------------------

  wire [NUM_EVENTS-1:0] pending_q;
  wire [     ARG_W-1:0] trip_arg_q;
  wire [     ARG_W-1:0] mean_arg_q;
  wire                  valid_q;
  wire [   ENTRY_W-1:0] data_q;

  reg  [NUM_EVENTS-1:0] pending_next;
  reg  [     ARG_W-1:0] trip_arg_next;
  reg  [     ARG_W-1:0] mean_arg_next;
  reg                   valid_next;
  reg  [   ENTRY_W-1:0] data_next;

  localparam LOG_STATE_W = NUM_EVENTS + 2 * ARG_W + 1 + ENTRY_W;

  brn_tmr_reg #(
      .WIDTH      (LOG_STATE_W),
      .RESET_VALUE({LOG_STATE_W{1'b0}})
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({pending_next, trip_arg_next, mean_arg_next, valid_next, data_next}),
      .q       ({pending_q, trip_arg_q, mean_arg_q, valid_q, data_q}),
      .mismatch()
  );

  // ---- Arrivals --------------------------------------------------------------

  reg [NUM_EVENTS-1:0] arrive;
  integer rail;

  always @* begin
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin
      arrive[NUM_KINDS*rail+KIND_RECOVER]      = recover_pulse[rail];
      arrive[NUM_KINDS*rail+KIND_TRIP]         = trip_pulse[rail];
      arrive[NUM_KINDS*rail+KIND_ACQUIRE_FAIL] = acquire_fail_pulse[rail];
      arrive[NUM_KINDS*rail+KIND_PERM_OFF]     = perm_off_pulse[rail];
      arrive[NUM_KINDS*rail+KIND_REPOWER]      = repower_pulse[rail];
      arrive[NUM_KINDS*rail+KIND_CLEARED]      = cleared_pulse[rail];
    end
  end

  // ---- Pick the lowest pending event ----------------------------------------

  wire    [NUM_EVENTS-1:0] pick = pending_q & (~pending_q + {{(NUM_EVENTS - 1) {1'b0}}, 1'b1});
  wire                     load = !valid_q || m_log_ready;

  reg     [   ENTRY_W-1:0] pick_entry;
  reg     [   ENTRY_W-1:0] entry;
  integer                  kind;

  always @* begin
    pick_entry = {ENTRY_W{1'b0}};
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin
      for (kind = 0; kind < NUM_KINDS; kind = kind + 1) begin
        case (kind)
          KIND_RECOVER: entry = {`BRN_EV_FSM_RECOVER, 14'd0, rail[1:0], UNIT_CODE};
          KIND_TRIP:
          entry = {`BRN_EV_RAIL_TRIP, trip_arg_q[SENSE_W*rail+:SENSE_W], 10'd0, rail[1:0]};
          KIND_ACQUIRE_FAIL:
          entry = {`BRN_EV_ACQUIRE_FAIL, mean_arg_q[SENSE_W*rail+:SENSE_W], 10'd0, rail[1:0]};
          KIND_PERM_OFF: entry = {`BRN_EV_RAIL_PERM_OFF, 22'd0, rail[1:0]};
          KIND_REPOWER: entry = {`BRN_EV_RAIL_REPOWER, 22'd0, rail[1:0]};
          default: entry = {`BRN_EV_RAIL_CLEARED, 22'd0, rail[1:0]};
        endcase
        if (pick[NUM_KINDS*rail+kind]) pick_entry = pick_entry | entry;
      end
    end
  end

  // ---- Next state ------------------------------------------------------------

  wire    [NUM_EVENTS-1:0] taken = load ? pick : {NUM_EVENTS{1'b0}};
  wire    [NUM_EVENTS-1:0] lost = arrive & pending_q & ~taken;

  // Drops of one tick wait in a triplicated count and leave as one drop pulse a tick
  reg     [    DROP_W-1:0] lost_count;
  integer                  lost_index;

  always @* begin
    lost_count = {DROP_W{1'b0}};
    for (lost_index = 0; lost_index < NUM_EVENTS; lost_index = lost_index + 1)
    lost_count = lost_count + {{(DROP_W - 1) {1'b0}}, lost[lost_index]};
  end

  brn_log_drop #(
      .COUNT_W(DROP_W),
      .LOST_W (DROP_W),
      .TMR    (1)
  ) u_log_drop (
      .clk           (clk),
      .rst_n         (rst_n),
      .lost          (lost_count),
      .log_drop_pulse(log_drop_pulse)
  );

  always @* begin
    pending_next  = (pending_q & ~taken) | arrive;
    trip_arg_next = trip_arg_q;
    mean_arg_next = mean_arg_q;
    for (rail = 0; rail < NUM_RAILS; rail = rail + 1) begin
      if (trip_pulse[rail] && !(pending_q[NUM_KINDS*rail+KIND_TRIP] &&
                                !taken[NUM_KINDS*rail+KIND_TRIP])) begin
        trip_arg_next[SENSE_W*rail+:SENSE_W] = trip_sample;
      end
      if (acquire_fail_pulse[rail] && !(pending_q[NUM_KINDS*rail+KIND_ACQUIRE_FAIL] &&
                                        !taken[NUM_KINDS*rail+KIND_ACQUIRE_FAIL])) begin
        mean_arg_next[SENSE_W*rail+:SENSE_W] = acquire_mean[SENSE_W*rail+:SENSE_W];
      end
    end

    valid_next = valid_q;
    data_next  = data_q;
    if (load) begin
      valid_next = |pending_q;
      data_next  = pick_entry;
    end
  end

  assign m_log_valid = valid_q;
  assign m_log_data  = data_q;

endmodule
