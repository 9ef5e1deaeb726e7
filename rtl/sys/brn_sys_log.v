// ============================================================================
// brn_sys_log.v : event-log entries of the system unit
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_log (
    input  wire                        clk,
    input  wire                        rst_n,
    // Events, one slot each
    input  wire                        pps_jump,
    input  wire [  `BRN_LOG_ARG_W-1:0] pps_jump_arg,
    input  wire                        time_loaded,
    input  wire                        wdog_expire,
    input  wire                        defer_start,
    input  wire [  `BRN_LOG_ARG_W-1:0] defer_arg,
    input  wire                        fsm_recover,
    input  wire [  `BRN_LOG_ARG_W-1:0] fsm_recover_arg,
    input  wire                        activated,
    input  wire [  `BRN_LOG_ARG_W-1:0] activate_arg,
    // Log stream
    output wire                        m_log_valid,
    input  wire                        m_log_ready,
    output wire [`BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire [                 2:0] drop_count
);

  localparam NUM_SLOTS = 6;
  localparam ARG_W = `BRN_LOG_ARG_W;
  localparam CODE_W = `BRN_LOG_CODE_W;

  localparam SLOT_PPS_JUMP = 0;
  localparam SLOT_TIME_LOADED = 1;
  localparam SLOT_WATCHDOG = 2;
  localparam SLOT_DEFER = 3;
  localparam SLOT_FSM_RECOVER = 4;
  localparam SLOT_ACTIVATE = 5;

  // ---- Slot inputs --------------------------------------------------------------

  wire [       NUM_SLOTS-1:0] event_valid;
  wire [ NUM_SLOTS*ARG_W-1:0] event_arg;
  wire [NUM_SLOTS*CODE_W-1:0] slot_code;

  assign event_valid[SLOT_PPS_JUMP]                 = pps_jump;
  assign event_valid[SLOT_TIME_LOADED]              = time_loaded;
  assign event_valid[SLOT_WATCHDOG]                 = wdog_expire;
  assign event_valid[SLOT_DEFER]                    = defer_start;
  assign event_valid[SLOT_FSM_RECOVER]              = fsm_recover;
  assign event_valid[SLOT_ACTIVATE]                 = activated;

  assign event_arg[SLOT_PPS_JUMP*ARG_W+:ARG_W]      = pps_jump_arg;
  assign event_arg[SLOT_TIME_LOADED*ARG_W+:ARG_W]   = {ARG_W{1'b0}};
  assign event_arg[SLOT_WATCHDOG*ARG_W+:ARG_W]      = {ARG_W{1'b0}};
  assign event_arg[SLOT_DEFER*ARG_W+:ARG_W]         = defer_arg;
  assign event_arg[SLOT_FSM_RECOVER*ARG_W+:ARG_W]   = fsm_recover_arg;
  assign event_arg[SLOT_ACTIVATE*ARG_W+:ARG_W]      = activate_arg;

  assign slot_code[SLOT_PPS_JUMP*CODE_W+:CODE_W]    = `BRN_EV_PPS_JUMP;
  assign slot_code[SLOT_TIME_LOADED*CODE_W+:CODE_W] = `BRN_EV_TIME_LOADED;
  assign slot_code[SLOT_WATCHDOG*CODE_W+:CODE_W]    = `BRN_EV_WATCHDOG;
  assign slot_code[SLOT_DEFER*CODE_W+:CODE_W]       = `BRN_EV_BOUNDARY_DEFER;
  assign slot_code[SLOT_FSM_RECOVER*CODE_W+:CODE_W] = `BRN_EV_FSM_RECOVER;
  assign slot_code[SLOT_ACTIVATE*CODE_W+:CODE_W]    = `BRN_EV_ACTIVATE;

  // ---- Output register ------------------------------------------------------------

  reg                            out_valid_reg;
  reg     [`BRN_LOG_W_ENTRY-1:0] out_data_reg;
  wire                           out_free = !out_valid_reg || m_log_ready;

  // ---- Slots ----------------------------------------------------------------------

  reg     [       NUM_SLOTS-1:0] slot_valid_reg;
  reg     [ NUM_SLOTS*ARG_W-1:0] slot_arg_reg;

  // Lowest slot first
  reg     [       NUM_SLOTS-1:0] take;
  reg     [`BRN_LOG_W_ENTRY-1:0] take_entry;
  reg                            found;
  integer                        slot;

  always @* begin
    take       = {NUM_SLOTS{1'b0}};
    take_entry = {`BRN_LOG_W_ENTRY{1'b0}};
    found      = 1'b0;
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (out_free && slot_valid_reg[slot] && !found) begin
        take[slot] = 1'b1;
        take_entry = {slot_code[slot*CODE_W+:CODE_W], slot_arg_reg[slot*ARG_W+:ARG_W]};
        found      = 1'b1;
      end
    end
  end

  // A new event finds its slot either empty or leaving this tick, else it is dropped.
  wire [NUM_SLOTS-1:0] slot_open = ~slot_valid_reg | take;
  wire [NUM_SLOTS-1:0] store = event_valid & slot_open;
  wire [NUM_SLOTS-1:0] dropped = event_valid & ~slot_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      slot_valid_reg <= (slot_valid_reg & ~take) | store;
    end
  end

  genvar index;
  generate
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin : g_slot_arg
      always @(posedge clk) begin
        if (store[index]) slot_arg_reg[index*ARG_W+:ARG_W] <= event_arg[index*ARG_W+:ARG_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= found;
    end
  end

  always @(posedge clk) begin
    if (out_free && found) out_data_reg <= take_entry;
  end

  assign m_log_valid = out_valid_reg;
  assign m_log_data  = out_data_reg;

  // ---- Drops --------------------------------------------------------------------

  // Registered to keep the deferral and slot logic out of the LOG_DROPPED adder,
  // so a dropped entry of this unit counts one tick after its event.
  // Triplicated like LOG_DROPPED itself, which adds it without a check
  wire [2:0] drop_sum = {2'b00, dropped[0]} + {2'b00, dropped[1]} + {2'b00, dropped[2]} +
      {2'b00, dropped[3]} + {2'b00, dropped[4]} + {2'b00, dropped[5]};

  brn_tmr_reg #(
      .WIDTH      (3),
      .RESET_VALUE(3'd0)
  ) u_drop_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (drop_sum),
      .q       (drop_count),
      .mismatch()
  );

endmodule
