// ============================================================================
// brn_sys_period.v : period scheduler, bank switch and period records
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_period (
    input  wire                            clk,
    input  wire                            rst_n,
    // Time and registers
    input  wire                            second_tick,
    input  wire [         `BRN_TICK_W-1:0] local_tick,
    input  wire [        `BRN_MTIME_W-1:0] mission_time,
    input  wire [                     5:0] period_len,
    input  wire [   `BRN_NUM_CHANNELS-1:0] chan_active,
    // Histogram halves
    input  wire [                     1:0] half_free,
    // Configuration engine
    input  wire                            rec_wr_valid,
    input  wire                            rec_wr_bank,
    input  wire [       `BRN_SOURCE_W-1:0] rec_wr_source,
    input  wire [      `BRN_VERSION_W-1:0] rec_wr_version,
    input  wire                            rec_wr_intact,
    input  wire                            rec_wr_bad,
    input  wire                            activate_valid,
    output wire                            activate_ready,
    input  wire                            activate_bank,
    input  wire                            activate_safe,
    input  wire                            swap_set_valid,
    input  wire                            swap_clear_valid,
    // Period state
    output wire                            cur_parity,
    output wire                            cur_bank,
    output wire                            processing_en,
    output wire                            boundary_pulse,
    output wire [   `BRN_PERIOD_NUM_W-1:0] period_num,
    output wire                            swap_pending,
    output wire                            deferred,
    output wire [                     1:0] bank_usable,
    output wire [       `BRN_SOURCE_W-1:0] cur_source,
    output wire [                    19:0] bank0_record,
    output wire [                    19:0] bank1_record,
    // Period records
    input  wire                            hdr_parity,
    output wire [`BRN_PERIOD_RECORD_W-1:0] hdr_record,
    output wire [   `BRN_NUM_CHANNELS-1:0] hdr_chan_mask,
    // Events
    output wire                            defer_start,
    output wire [      `BRN_LOG_ARG_W-1:0] defer_arg,
    output wire                            activated,
    output wire [      `BRN_LOG_ARG_W-1:0] activate_arg,
    output wire                            safe_entered
);

  localparam NUM_W = `BRN_PERIOD_NUM_W;
  localparam SEC_W = 32;
  localparam [SEC_W-1:0] SEC_MAX = {SEC_W{1'b1}};

  // Bank record {version, bad, intact, source}
  localparam BANK_REC_W = 20;

  // Period record fields, the header layout plus the channel mask on top
  localparam REC_W = 228;
  localparam REC_TICK_LO = 96;
  localparam REC_SEC_LO = 128;
  localparam REC_LEN_LO = 160;
  localparam REC_CHANGED = 211;
  localparam REC_MASK_LO = 212;

  // ---- Bank records ---------------------------------------------------------------

  wire [BANK_REC_W-1:0] bank_rec[0:1];
  wire [BANK_REC_W-1:0] bank_rec_wdata = {rec_wr_version, rec_wr_bad, rec_wr_intact, rec_wr_source};

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank_rec
      brn_tmr_reg #(
          .WIDTH      (BANK_REC_W),
          .RESET_VALUE(0)
      ) u_record (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (rec_wr_valid && rec_wr_bank == bank),
          .wdata   (bank_rec_wdata),
          .q       (bank_rec[bank]),
          .mismatch()
      );

      assign bank_usable[bank] = (bank_rec[bank][1:0] == `BRN_SOURCE_A ||
          bank_rec[bank][1:0] == `BRN_SOURCE_B) && !bank_rec[bank][3];
    end
  endgenerate

  assign bank0_record = bank_rec[0];
  assign bank1_record = bank_rec[1];

  // ---- Period state ----------------------------------------------------------------

  // Boundary and closing flags, ready, active, deferred, pending swap, bank and
  // number share one triplicated word, so no voted state can mix two periods.
  localparam STATE_W = NUM_W + 7;

  wire boundary_q;
  wire closing_q;
  wire ack_q;
  wire active_q;
  wire deferred_q;
  wire pending_q;
  wire bank_q;
  wire [NUM_W-1:0] number_q;

  reg boundary_next;
  reg closing_next;
  reg ack_next;
  reg active_next;
  reg deferred_next;
  reg pending_next;
  reg bank_next;
  reg [NUM_W-1:0] number_next;

  wire [SEC_W-1:0] seconds_q;
  wire [5:0] len_less_one = period_len - 1'b1;
  wire [SEC_W-1:0] seconds_now = (second_tick && seconds_q != SEC_MAX) ? seconds_q + 1'b1 :
      seconds_q;

  wire parity_q = number_q[0];
  wire new_parity = active_q ? !parity_q : 1'b0;
  wire half_ready = half_free[new_parity];

  wire forced_req = activate_valid && !ack_q;
  // Seconds before this one reach PERIOD_LEN - 1, compared without a carry chain
  wire due = active_q && second_tick && (|seconds_q[SEC_W-1:6] || seconds_q[5:0] >= len_less_one);
  wire boundary_now = (forced_req || due) && half_ready;

  // A clear in the decision tick cancels the swap, because the shadow bank is
  // being rewritten.
  wire pending_eff = !swap_clear_valid && (swap_set_valid || pending_q);

  always @* begin
    boundary_next = boundary_now;
    closing_next  = boundary_now && active_q;
    ack_next      = boundary_now && forced_req;
    active_next   = active_q || boundary_now;
    deferred_next = deferred_q;
    pending_next  = pending_eff;
    bank_next     = bank_q;
    number_next   = number_q;
    if (boundary_now) begin
      deferred_next = 1'b0;
      pending_next  = 1'b0;
      bank_next     = forced_req ? activate_bank : bank_q ^ pending_eff;
      number_next   = active_q ? number_q + 1'b1 : {NUM_W{1'b0}};
    end else if (second_tick) begin
      deferred_next = due;
    end
  end

  brn_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(0)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .wdata({
        boundary_next,
        closing_next,
        ack_next,
        active_next,
        deferred_next,
        pending_next,
        bank_next,
        number_next
      }),
      .q({boundary_q, closing_q, ack_q, active_q, deferred_q, pending_q, bank_q, number_q}),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (SEC_W),
      .RESET_VALUE(0)
  ) u_seconds (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (boundary_now ? {SEC_W{1'b0}} : seconds_now),
      .q       (seconds_q),
      .mismatch()
  );

  assign cur_parity     = parity_q;
  assign cur_bank       = bank_q;
  assign processing_en  = active_q;
  assign boundary_pulse = boundary_q;
  assign activate_ready = ack_q;
  assign period_num     = number_q;
  assign swap_pending   = pending_q;
  assign deferred       = deferred_q;
  assign cur_source     = active_q ? bank_rec[bank_q][1:0] : `BRN_SOURCE_NONE;

  // ---- Events -----------------------------------------------------------------------

  assign defer_start    = due && !half_ready && !deferred_q;
  assign defer_arg      = number_q[`BRN_LOG_ARG_W-1:0];
  assign activated      = boundary_q && ack_q;
  assign activate_arg   = {{(`BRN_LOG_ARG_W - 3) {1'b0}}, bank_rec[bank_q][1:0], bank_q};
  assign safe_entered   = activated && activate_safe;

  // ---- Period records ----------------------------------------------------------------

  // A record starts in the boundary tick. Its second count is filled in the
  // last tick of its period, which may be that same tick, and its tick length
  // in the next boundary tick, where one subtraction gives it.
  wire [REC_W-1:0] start_value = {
    chan_active,
    1'b0,
    bank_rec[bank_q][1:0] == `BRN_SOURCE_SAFE,
    bank_rec[bank_q][1:0],
    bank_rec[bank_q][19:4],
    32'd0,
    32'd0,
    local_tick,
    mission_time,
    number_q
  };

  wire [REC_W-1:0] rec_q[0:1];

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_period_rec
      localparam [0:0] HALF = half;

      wire             current = active_q && parity_q == HALF;
      reg  [REC_W-1:0] rec_next;

      always @* begin
        rec_next = rec_q[half];
        if (boundary_q && parity_q == HALF) rec_next = start_value;
        if (closing_q && parity_q != HALF) begin
          rec_next[REC_LEN_LO+:`BRN_TICK_W] = local_tick - rec_q[half][REC_TICK_LO+:`BRN_TICK_W];
        end
        if (current) begin
          if (chan_active != rec_next[REC_MASK_LO+:`BRN_NUM_CHANNELS]) begin
            rec_next[REC_CHANGED] = 1'b1;
          end
          if (boundary_now) rec_next[REC_SEC_LO+:SEC_W] = seconds_now;
        end
      end

      brn_tmr_reg #(
          .WIDTH      (REC_W),
          .RESET_VALUE(0)
      ) u_record (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (1'b1),
          .wdata   (rec_next),
          .q       (rec_q[half]),
          .mismatch()
      );
    end
  endgenerate

  assign hdr_record = {
    {(`BRN_PERIOD_RECORD_W - REC_MASK_LO) {1'b0}}, rec_q[hdr_parity][REC_MASK_LO-1:0]
  };
  assign hdr_chan_mask = rec_q[hdr_parity][REC_MASK_LO+:`BRN_NUM_CHANNELS];

endmodule
