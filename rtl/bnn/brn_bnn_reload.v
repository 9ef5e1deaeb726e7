// ============================================================================
// brn_bnn_reload.v : classifier reload requests, held reports and bank state
// ============================================================================

`include "brn_defs.vh"

module brn_bnn_reload (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [                  2-1:0] bank_usable,
    output wire [                  2-1:0] bank_ok,
    output wire [                  2-1:0] bank_start_ok,
    output wire [                  2-1:0] bank_paused,
    output wire                           classifier_paused,
    output wire                           reload_req_valid,
    input  wire                           reload_req_ready,
    output wire                           reload_req_bank,
    output wire [                  5-1:0] reload_req_region,
    input  wire                           reload_done_valid,
    input  wire                           reload_done_ok,
    input  wire                           weight_ue_valid,
    input  wire [`BRN_NET_ROW_ADDR_W-1:0] weight_ue_addr,
    input  wire                           table_ue_valid,
    input  wire                           table_ue_config,
    input  wire                           table_ue_bank,
    input  wire [                  2-1:0] param_ue_all,
    input  wire                           net_scrub_ue,
    input  wire [`BRN_NET_ROW_ADDR_W-1:0] net_scrub_addr,
    input  wire                           anom_ue_valid,
    input  wire                           anom_ue_bank,
    input  wire [                  5-1:0] anom_ue_region,
    output wire                           active
);

  localparam ADDR_W = `BRN_NET_ROW_ADDR_W;
  localparam [7:0] LAST_ROW_COUNT = `BRN_NET_ROWS;

  // Every register below lives in one triplicated word, because a lost bit of the
  // outstanding flag or a false bad mark would pause the classifier for good.
  wire [1:0] bank_bad_reg;
  wire [1:0] reload_need_reg;
  wire [4:0] need_region0_reg;
  wire [4:0] need_region1_reg;
  wire       request_valid_reg;
  wire       request_bank_reg;
  wire [4:0] request_region_reg;
  wire       outstanding_reg;
  wire [1:0] param_held_reg;
  reg  [1:0] bank_bad_next;
  reg  [1:0] reload_need_next;
  reg  [4:0] need_region0_next;
  reg  [4:0] need_region1_next;
  reg        request_valid_next;
  reg        request_bank_next;
  reg  [4:0] request_region_next;
  reg        outstanding_next;
  reg  [1:0] param_held_next;
  assign bank_ok = bank_usable & ~bank_bad_reg;

  // Starts see the record of the tick before, so that no unit input reaches the anomaly
  // start. The bad mark clears in the tick this copy falls, which leaves no gap.
  reg [1:0] bank_usable_reg;

  always @(posedge clk) begin
    if (!rst_n) bank_usable_reg <= 2'b00;
    else bank_usable_reg <= bank_usable;
  end

  assign bank_start_ok = bank_usable_reg & ~bank_bad_reg;

  wire ue_bank = weight_ue_addr[ADDR_W-1];
  wire [4:0] ue_region = weight_ue_addr[7:3] + 5'd1;
  wire reload_busy = request_valid_reg || outstanding_reg;
  wire request_fire = request_valid_reg && reload_req_ready;
  wire reload_close = reload_done_valid && outstanding_reg;
  wire request_take = !reload_busy && (reload_need_reg != 2'b00);
  wire take_bank = !reload_need_reg[0];

  // A failed CLASSIFIER word, a parameter word of another unit or a word found bad by
  // the scrub asks for region 0, the parameter section, unless its bank already waits
  // for a reload. A request of the same tick for the same bank from a network row wins.
  wire [1:0] table_ue_flags = {
    table_ue_valid && table_ue_config && table_ue_bank,
    table_ue_valid && table_ue_config && !table_ue_bank
  };
  wire [1:0] param_flags = param_ue_all | table_ue_flags;
  wire [1:0] param_pending;
  wire [1:0] reload_paused;
  wire [1:0] param_reload = (param_flags | param_pending) & bank_ok & ~reload_paused;

  // A parameter word reported while its bank waits for another region, or in the tick
  // a row claims the bank, is held, and region 0 is asked for once that reload closes.
  // A region 0 reload that is waiting or not yet accepted rewrites the word itself. One
  // already accepted may have rewritten the word before this upset, so it is held too.
  wire [1:0] region0_covers;
  wire [1:0] row_claims;
  wire [1:0] region0_displaced;
  wire [1:0] param_hold = (param_flags & bank_ok & (reload_paused | row_claims) & ~region0_covers) |
      (region0_displaced & bank_ok);
  assign param_pending = param_held_reg & ~row_claims;
  wire [1:0] param_release = param_pending & ~reload_paused;

  wire net_scrub_bank = net_scrub_addr[ADDR_W-1];
  wire [4:0] net_scrub_region = net_scrub_addr[7:3] + 5'd1;
  wire              net_scrub_reload = net_scrub_ue && (net_scrub_addr[7:0] < LAST_ROW_COUNT) &&
      bank_ok[net_scrub_bank] && !reload_paused[net_scrub_bank];

  wire anom_reload = anom_ue_valid && bank_ok[anom_ue_bank] && !reload_paused[anom_ue_bank];

  // Pause per bank. A held report keeps its bank paused through the tick between the
  // close and its own request, so that no event starts a pass in that tick.
  assign reload_paused[0] = reload_need_reg[0] || (reload_busy && !request_bank_reg);
  assign reload_paused[1] = reload_need_reg[1] || (reload_busy && request_bank_reg);
  assign bank_paused = reload_paused | param_held_reg;
  assign classifier_paused = (bank_paused != 2'b00);

  assign region0_covers[0] = (reload_need_reg[0] && (need_region0_reg == 5'd0)) ||
      (request_valid_reg && !request_bank_reg && (request_region_reg == 5'd0));
  assign region0_covers[1] = (reload_need_reg[1] && (need_region1_reg == 5'd0)) ||
      (request_valid_reg && request_bank_reg && (request_region_reg == 5'd0));
  assign row_claims[0] = (net_scrub_reload && !net_scrub_bank) || (anom_reload && !anom_ue_bank) ||
      (weight_ue_valid && !ue_bank);
  assign row_claims[1] = (net_scrub_reload && net_scrub_bank) || (anom_reload && anom_ue_bank) ||
      (weight_ue_valid && ue_bank);

  // A pass that was running when its bank paused can still report a row, and that row's
  // region replaces a waiting region 0. The parameter report is then held like any other.
  assign region0_displaced[0] = reload_need_reg[0] && (need_region0_reg == 5'd0) &&
      !(request_take && !take_bank) && weight_ue_valid && !ue_bank;
  assign region0_displaced[1] = reload_need_reg[1] && (need_region1_reg == 5'd0) &&
      !(request_take && take_bank) && weight_ue_valid && ue_bank;

  // Held reports, requests, bad marks and regions
  always @* begin
    param_held_next     = (param_held_reg | param_hold) & bank_ok & ~param_release;
    reload_need_next    = reload_need_reg;
    request_valid_next  = request_valid_reg;
    outstanding_next    = outstanding_reg;
    bank_bad_next       = bank_bad_reg;
    need_region0_next   = need_region0_reg;
    need_region1_next   = need_region1_reg;
    request_bank_next   = request_bank_reg;
    request_region_next = request_region_reg;

    if (request_take) begin
      reload_need_next[take_bank] = 1'b0;
      request_valid_next          = 1'b1;
      request_bank_next           = take_bank;
      request_region_next         = take_bank ? need_region1_reg : need_region0_reg;
    end
    if (param_reload[0]) reload_need_next[0] = 1'b1;
    if (param_reload[1]) reload_need_next[1] = 1'b1;
    if (net_scrub_reload) reload_need_next[net_scrub_bank] = 1'b1;
    if (anom_reload) reload_need_next[anom_ue_bank] = 1'b1;
    if (weight_ue_valid) reload_need_next[ue_bank] = 1'b1;
    if (request_fire) begin
      request_valid_next = 1'b0;
      outstanding_next   = 1'b1;
    end
    if (reload_close) outstanding_next = 1'b0;

    // The local mark holds only until the system record shows the bank unusable
    if (!bank_usable[0]) bank_bad_next[0] = 1'b0;
    if (!bank_usable[1]) bank_bad_next[1] = 1'b0;
    if (reload_close && !reload_done_ok) bank_bad_next[request_bank_reg] = 1'b1;

    if (param_reload[0]) need_region0_next = 5'd0;
    if (param_reload[1]) need_region1_next = 5'd0;
    if (net_scrub_reload && !net_scrub_bank) need_region0_next = net_scrub_region;
    if (net_scrub_reload && net_scrub_bank) need_region1_next = net_scrub_region;
    if (anom_reload && !anom_ue_bank) need_region0_next = anom_ue_region;
    if (anom_reload && anom_ue_bank) need_region1_next = anom_ue_region;
    if (weight_ue_valid && !ue_bank) need_region0_next = ue_region;
    if (weight_ue_valid && ue_bank) need_region1_next = ue_region;
  end

  localparam STATE_W = 24;

  /* verilator lint_off PINCONNECTEMPTY */
  brn_tmr_reg #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .wdata({
        param_held_next,
        bank_bad_next,
        reload_need_next,
        need_region0_next,
        need_region1_next,
        request_valid_next,
        request_bank_next,
        request_region_next,
        outstanding_next
      }),
      .q({
        param_held_reg,
        bank_bad_reg,
        reload_need_reg,
        need_region0_reg,
        need_region1_reg,
        request_valid_reg,
        request_bank_reg,
        request_region_reg,
        outstanding_reg
      }),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign reload_req_valid  = request_valid_reg;
  assign reload_req_bank   = request_bank_reg;
  assign reload_req_region = request_region_reg;
  assign active            = reload_busy || (reload_need_reg != 2'b00) || (param_held_reg != 2'b00);

endmodule
