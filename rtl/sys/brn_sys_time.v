// ============================================================================
// brn_sys_time.v : local tick, mission time, PPS flywheel and watchdog
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_time (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      pps,
    // Registers
    input  wire [              23:0] pps_tol,
    input  wire [              23:0] pps_tol_next,
    input  wire [  `BRN_MTIME_W-1:0] time_load_next,
    input  wire                      time_arm,
    input  wire                      time_arm_next,
    input  wire                      wdog_en,
    input  wire [`BRN_SECONDS_W-1:0] wdog_limit,
    input  wire                      wdog_kick,
    // Timebases
    output wire [   `BRN_TICK_W-1:0] local_tick,
    output wire [  `BRN_MTIME_W-1:0] mission_time,
    output wire                      second_tick,
    // Events
    output wire                      time_loaded,
    output wire                      pps_jump,
    output wire [`BRN_LOG_ARG_W-1:0] pps_jump_count,
    output wire [              16:0] pps_status,
    output wire                      wdog_expire,
    output wire [`BRN_SECONDS_W-1:0] wdog_count
);

  localparam FLY_W = 26;
  localparam [31:0] SECOND_TICKS = `BRN_TICKS_PER_SECOND;
  localparam [FLY_W-1:0] TICKS_PER_SECOND = SECOND_TICKS[FLY_W-1:0];
  localparam [FLY_W-1:0] FLY_LAST = TICKS_PER_SECOND - 1'b1;
  localparam [FLY_W-1:0] TOL_RESET = 6400;
  localparam [FLY_W-1:0] LIMIT_RESET = TICKS_PER_SECOND - TOL_RESET;
  localparam JUMPS_W = 16;
  localparam [JUMPS_W-1:0] JUMPS_MAX = {JUMPS_W{1'b1}};
  localparam SYNC_COPIES = 3;

  // ---- Local tick ------------------------------------------------------------

  wire [`BRN_TICK_W-1:0] local_tick_q;

  brn_tmr_reg #(
      .WIDTH      (`BRN_TICK_W),
      .RESET_VALUE(0)
  ) u_local_tick (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (local_tick_q + 1'b1),
      .q       (local_tick_q),
      .mismatch()
  );

  assign local_tick = local_tick_q;

  // ---- PPS synchronizers ---------------------------------------------------------

  // Three synchronizers are voted so that one upset stage cannot fake an edge.
  wire [SYNC_COPIES-1:0] pps_sync;

  genvar copy;
  generate
    for (copy = 0; copy < SYNC_COPIES; copy = copy + 1) begin : g_pps_sync
      brn_sync #(
          .WIDTH      (1),
          .STAGES     (2),
          .RESET_VALUE(0)
      ) u_sync (
          .clk  (clk),
          .rst_n(rst_n),
          .d    (pps),
          .q    (pps_sync[copy])
      );
    end
  endgenerate

  wire pps_level = (pps_sync[0] && pps_sync[1]) || (pps_sync[1] && pps_sync[2]) ||
      (pps_sync[0] && pps_sync[2]);

  // ---- Edge detect ------------------------------------------------------------

  // The edge is seen one tick early on the synchronizer output and recognized
  // one tick later, so mission time can hold the load value in the edge tick.
  wire pps_last;
  wire pps_edge;
  wire pps_early = pps_level && !pps_last;

  brn_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(0)
  ) u_pps_edge (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({pps_early, pps_level}),
      .q       ({pps_edge, pps_last}),
      .mismatch()
  );

  // ---- Mission time -------------------------------------------------------------

  // The high word counts in the tick after an all-ones low word. That fact is
  // registered a tick ahead with the count, so no carry runs through 64 bits.
  localparam HALF_W = `BRN_MTIME_W / 2;
  localparam [HALF_W-1:0] LOW_LAST = {HALF_W{1'b1}};

  wire [`BRN_MTIME_W-1:0] mission_time_q;
  wire low_full_q;
  wire [HALF_W-1:0] mission_low = mission_time_q[HALF_W-1:0];
  wire [HALF_W-1:0] mission_high = mission_time_q[`BRN_MTIME_W-1:HALF_W];
  wire [HALF_W-1:0] mission_high_next = low_full_q ? mission_high + 1'b1 : mission_high;
  wire load_now = pps_early && time_arm_next;
  wire                    low_full_next = load_now ? time_load_next[HALF_W-1:0] == LOW_LAST :
      mission_low == LOW_LAST - 1'b1;

  brn_tmr_reg #(
      .WIDTH      (`BRN_MTIME_W + 1),
      .RESET_VALUE(0)
  ) u_mission_time (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .wdata({low_full_next, load_now ? time_load_next : {mission_high_next, mission_low + 1'b1}}),
      .q({low_full_q, mission_time_q}),
      .mismatch()
  );

  assign mission_time = mission_time_q;
  assign time_loaded  = pps_edge && time_arm;

  // ---- Flywheel -------------------------------------------------------------------

  wire [FLY_W-1:0] fly_q;
  wire [FLY_W-1:0] tolerance = {{(FLY_W - 24) {1'b0}}, pps_tol};

  // E - T is formed a tick ahead from the next PPS_TOL value, which keeps the
  // subtraction out of the edge tick and the rule exact in every tick.
  wire [FLY_W-1:0] early_limit;

  brn_tmr_reg #(
      .WIDTH      (FLY_W),
      .RESET_VALUE(LIMIT_RESET)
  ) u_early_limit (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (TICKS_PER_SECOND - {{(FLY_W - 24) {1'b0}}, pps_tol_next}),
      .q       (early_limit),
      .mismatch()
  );

  wire within_tol = fly_q <= tolerance;
  wire after_limit = fly_q >= early_limit;
  wire fly_end = fly_q >= FLY_LAST;
  wire fly_restart = pps_edge || fly_end;

  wire pps_second = pps_edge && !within_tol;
  wire second_q;

  assign pps_jump = pps_second && !after_limit;

  // The second tick is registered from the next tick's count, edge and
  // tolerance, all known a tick ahead, so its users start from a flop. After a
  // restart the count is 0 and no rule gives a second tick.
  wire [FLY_W-1:0] tolerance_next = {{(FLY_W - 24) {1'b0}}, pps_tol_next};
  wire second_ahead = !fly_restart &&
      (pps_early ? fly_q >= tolerance_next : fly_q >= FLY_LAST - 1'b1);

  brn_tmr_reg #(
      .WIDTH      (FLY_W + 1),
      .RESET_VALUE(0)
  ) u_flywheel (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({second_ahead, fly_restart ? {FLY_W{1'b0}} : fly_q + 1'b1}),
      .q       ({second_q, fly_q}),
      .mismatch()
  );

  assign second_tick = second_q;

  assign pps_jump_count = fly_q[`BRN_LOG_ARG_W-1:0];

  // ---- PPS status ----------------------------------------------------------------

  wire [JUMPS_W-1:0] jumps_q;
  wire               pps_seen_q;
  wire [JUMPS_W-1:0] jumps_next = (pps_jump && jumps_q != JUMPS_MAX) ? jumps_q + 1'b1 : jumps_q;

  brn_tmr_reg #(
      .WIDTH      (JUMPS_W + 1),
      .RESET_VALUE(0)
  ) u_pps_status (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({pps_seen_q || pps_edge, jumps_next}),
      .q       ({pps_seen_q, jumps_q}),
      .mismatch()
  );

  assign pps_status = {pps_seen_q, jumps_q};

  // ---- Watchdog -----------------------------------------------------------------

  wire [`BRN_SECONDS_W-1:0] wdog_q;
  wire [  `BRN_SECONDS_W:0] wdog_plus = {1'b0, wdog_q} + 1'b1;
  wire                      wdog_reached = wdog_plus >= {1'b0, wdog_limit};

  reg  [`BRN_SECONDS_W-1:0] wdog_next;

  assign wdog_expire = wdog_en && second_tick && wdog_reached;

  always @* begin
    wdog_next = wdog_q;
    if (!wdog_en || wdog_kick || wdog_expire) begin
      wdog_next = {`BRN_SECONDS_W{1'b0}};
    end else if (second_tick) begin
      wdog_next = wdog_plus[`BRN_SECONDS_W-1:0];
    end
  end

  brn_tmr_reg #(
      .WIDTH      (`BRN_SECONDS_W),
      .RESET_VALUE(0)
  ) u_watchdog (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (wdog_next),
      .q       (wdog_q),
      .mismatch()
  );

  assign wdog_count = wdog_q;

endmodule
