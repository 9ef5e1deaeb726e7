// ============================================================================
// brn_cfg_banks.v : bank records and shadow bank release tracking
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_cfg_banks (
    input  wire                       clk_free,
    input  wire                       tick_en,
    input  wire                       rst_n,
    // Records written by the engine
    input  wire                       rec_valid,
    input  wire                       rec_bank,
    input  wire [  `BRN_SOURCE_W-1:0] rec_source,
    input  wire [ `BRN_VERSION_W-1:0] rec_version,
    input  wire                       rec_intact,
    input  wire                       rec_bad,
    // Periods and the pending swap
    input  wire                       boundary_pulse,
    input  wire                       cur_parity,
    input  wire                       cur_bank,
    input  wire                       half_closed_valid,
    input  wire                       half_closed_parity,
    input  wire                       swap_set,
    input  wire                       swap_clear,
    input  wire                       swap_bank,
    // Queries
    input  wire                       query_bank,
    output wire [  `BRN_SOURCE_W-1:0] query_source,
    output wire [ `BRN_VERSION_W-1:0] query_version,
    output wire                       query_intact,
    output wire                       query_bad,
    output wire [2*`BRN_RECORD_W-1:0] records,
    output wire                       shadow_released,
    output wire                       staged_waiting,
    output wire                       staged,
    output wire                       staged_bank
);

  // ---- Bank records -----------------------------------------------------------

  // Source, version, intact and bad flags of each bank as last recorded.
  localparam RECORD_W = `BRN_RECORD_W;

  wire [2*RECORD_W-1:0] record_q;
  reg  [2*RECORD_W-1:0] record_next;

  always @* begin
    record_next = record_q;
    record_next[rec_bank*RECORD_W+:RECORD_W] = {rec_bad, rec_intact, rec_version, rec_source};
  end

  brn_tmr_reg #(
      .WIDTH      (2 * RECORD_W),
      .RESET_VALUE({(2 * RECORD_W) {1'b0}})
  ) u_records (
      .clk     (clk_free),
      .rst_n   (rst_n),
      .we      (tick_en && rec_valid),
      .wdata   (record_next),
      .q       (record_q),
      .mismatch()
  );

  assign query_source  = record_q[query_bank*RECORD_W+:`BRN_SOURCE_W];
  assign query_version = record_q[query_bank*RECORD_W+`BRN_SOURCE_W+:`BRN_VERSION_W];
  assign query_intact  = record_q[query_bank*RECORD_W+`BRN_RECORD_INTACT];
  assign query_bad     = record_q[query_bank*RECORD_W+`BRN_RECORD_BAD];
  assign records       = record_q;

  // ---- Release tracking -------------------------------------------------------

  // Per half: a period is open and the bank it uses, then the staged swap.
  localparam TRACK_W = 6;
  localparam TRACK_OPEN = 0;
  localparam TRACK_BANK = 2;
  localparam TRACK_STAGED = 4;
  localparam TRACK_STAGED_BANK = 5;

  wire [TRACK_W-1:0] track_q;
  reg  [TRACK_W-1:0] track_next;

  // A boundary takes any pending swap, also one set in the same tick, as the
  // period scheduler does.
  always @* begin
    track_next = track_q;
    if (swap_clear) track_next[TRACK_STAGED] = 1'b0;
    if (swap_set) begin
      track_next[TRACK_STAGED]      = 1'b1;
      track_next[TRACK_STAGED_BANK] = swap_bank;
    end
    if (boundary_pulse) begin
      track_next[TRACK_OPEN+cur_parity] = 1'b1;
      track_next[TRACK_BANK+cur_parity] = cur_bank;
      track_next[TRACK_STAGED]          = 1'b0;
    end
    if (half_closed_valid) track_next[TRACK_OPEN+half_closed_parity] = 1'b0;
  end

  brn_tmr_reg #(
      .WIDTH      (TRACK_W),
      .RESET_VALUE({TRACK_W{1'b0}})
  ) u_track (
      .clk     (clk_free),
      .rst_n   (rst_n),
      .we      (tick_en),
      .wdata   (track_next),
      .q       (track_q),
      .mismatch()
  );

  wire shadow = !cur_bank;
  wire shadow_used0 = track_q[TRACK_OPEN] && (track_q[TRACK_BANK] == shadow);
  wire shadow_used1 = track_q[TRACK_OPEN+1] && (track_q[TRACK_BANK+1] == shadow);

  assign shadow_released = !shadow_used0 && !shadow_used1;
  assign staged_waiting  = track_q[TRACK_STAGED] && (track_q[TRACK_STAGED_BANK] != query_bank);
  assign staged          = track_q[TRACK_STAGED];
  assign staged_bank     = track_q[TRACK_STAGED_BANK];

endmodule
