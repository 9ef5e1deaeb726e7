// ============================================================================
// brn_scrub_seq.v : scrub pass order, pacing and pass timing
// ============================================================================

`include "brn_defs.vh"

module brn_scrub_seq #(
    parameter [`BRN_NUM_MEM_KINDS-1:0] CLIENT_EN = {`BRN_NUM_MEM_KINDS{1'b1}}
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           init_done,
    input  wire [`BRN_SCRUB_PERIOD_W-1:0] scrub_period,
    output wire [ `BRN_NUM_MEM_KINDS-1:0] scrub_req_valid,
    input  wire [ `BRN_NUM_MEM_KINDS-1:0] scrub_req_ready,
    output wire [  `BRN_SCRUB_ADDR_W-1:0] scrub_req_addr,
    output wire [ `BRN_NUM_MEM_KINDS-1:0] scrub_req_pending,
    input  wire [ `BRN_NUM_MEM_KINDS-1:0] scrub_rsp_valid,
    input  wire [ `BRN_NUM_MEM_KINDS-1:0] scrub_rsp_corrected,
    input  wire [ `BRN_NUM_MEM_KINDS-1:0] scrub_rsp_uncorrectable,
    output wire                           scrub_pass_pulse,
    output wire                           scrub_slow_pulse,
    output wire [                   31:0] pass_ticks,
    output wire [                   31:0] passes,
    output wire                           result_valid,
    output wire [    `BRN_MEM_KIND_W-1:0] result_kind,
    output wire [  `BRN_SCRUB_ADDR_W-1:0] result_addr,
    output wire                           result_uncorrectable,
    output wire                           slow_end_valid,
    output wire [     `BRN_LOG_ARG_W-1:0] slow_end_arg
);

  localparam KINDS = `BRN_NUM_MEM_KINDS;
  localparam KIND_W = `BRN_MEM_KIND_W;
  localparam ADDR_W = `BRN_SCRUB_ADDR_W;
  localparam PERIOD_W = `BRN_SCRUB_PERIOD_W;
  localparam COUNT_W = 32;
  localparam [KIND_W-1:0] NO_KIND = KINDS;
  localparam [PERIOD_W-1:0] PERIOD_MIN = `BRN_SCRUB_PERIOD_MIN;
  localparam [PERIOD_W-1:0] PERIOD_MAX = `BRN_SCRUB_PERIOD_MAX;
  localparam [COUNT_W-1:0] SLOW_TICKS = `BRN_SCRUB_SLOW_TICKS;
  localparam [COUNT_W-1:0] SLOW_MARK = SLOW_TICKS + 1'b1;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // ---- Client tables -------------------------------------------------------

  // Kind after `kind` whose client is enabled, or NO_KIND past the last one
  function [KIND_W-1:0] next_enabled;
    input integer kind;
    integer index;
    begin
      next_enabled = NO_KIND;
      for (index = KINDS - 1; index > kind; index = index - 1)
      if (CLIENT_EN[index]) next_enabled = index[KIND_W-1:0];
    end
  endfunction

  localparam [KIND_W-1:0] FIRST_KIND = next_enabled(-1);

  wire [ADDR_W-1:0] last_word[0:KINDS-1];
  wire [KIND_W-1:0] next_kind[0:KINDS-1];

  assign last_word[`BRN_MEM_INGRESS]  = `BRN_SCRUB_WORDS_INGRESS - 1;
  assign last_word[`BRN_MEM_SHAPER]   = `BRN_SCRUB_WORDS_SHAPER - 1;
  assign last_word[`BRN_MEM_COINC]    = `BRN_SCRUB_WORDS_COINC - 1;
  assign last_word[`BRN_MEM_FEAT]     = `BRN_SCRUB_WORDS_FEAT - 1;
  assign last_word[`BRN_MEM_CLASSIFIER]    = `BRN_SCRUB_WORDS_CLASSIFIER - 1;
  assign last_word[`BRN_MEM_NETWORK]  = `BRN_SCRUB_WORDS_NETWORK - 1;
  assign last_word[`BRN_MEM_QUEUE]    = `BRN_SCRUB_WORDS_QUEUE - 1;
  assign last_word[`BRN_MEM_COUNTERS] = `BRN_SCRUB_WORDS_COUNTERS - 1;
  assign last_word[`BRN_MEM_PRESCALE] = `BRN_SCRUB_WORDS_PRESCALE - 1;
  assign last_word[`BRN_MEM_CFG]      = `BRN_SCRUB_WORDS_CFG - 1;

  genvar kind;
  generate
    for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_next
      localparam [KIND_W-1:0] NEXT = next_enabled(kind);
      assign next_kind[kind] = NEXT;
    end
  endgenerate

  // ---- Pass state ----------------------------------------------------------

  reg                 running_reg;
  reg                 running_next;
  reg                 waiting_reg;
  reg                 waiting_next;
  reg                 first_reg;
  reg                 first_next;
  reg  [  KIND_W-1:0] kind_reg;
  reg  [  KIND_W-1:0] kind_next;
  reg  [  ADDR_W-1:0] addr_reg;
  reg  [  ADDR_W-1:0] addr_next;
  reg  [ COUNT_W-1:0] elapsed_reg;
  reg  [ COUNT_W-1:0] elapsed_next;
  reg  [ COUNT_W-1:0] pass_ticks_reg;
  reg  [ COUNT_W-1:0] pass_ticks_next;
  reg  [ COUNT_W-1:0] passes_reg;
  reg  [ COUNT_W-1:0] passes_next;
  reg  [PERIOD_W-1:0] period;

  wire [   KINDS-1:0] kind_select = {{(KINDS - 1) {1'b0}}, 1'b1} << kind_reg;

  always @* begin
    if (scrub_period < PERIOD_MIN) period = PERIOD_MIN;
    else if (scrub_period > PERIOD_MAX) period = PERIOD_MAX;
    else period = scrub_period;
  end

  // Ticks since the last start, so a start needs elapsed >= period x 65,536
  wire period_over = elapsed_reg[COUNT_W-1:`BRN_SCRUB_PERIOD_SHIFT] >= period;
  wire start = !running_reg && init_done && (first_reg || period_over) && FIRST_KIND != NO_KIND;

  wire request = running_reg && !waiting_reg;
  wire taken = request && |(scrub_req_ready & kind_select);
  wire answered = running_reg && waiting_reg && |(scrub_rsp_valid & kind_select);
  wire last_of_kind = addr_reg == last_word[kind_reg];
  wire pass_end = answered && last_of_kind && next_kind[kind_reg] == NO_KIND;

  always @* begin
    running_next    = running_reg;
    waiting_next    = waiting_reg;
    first_next      = first_reg;
    kind_next       = kind_reg;
    addr_next       = addr_reg;
    pass_ticks_next = pass_ticks_reg;
    passes_next     = passes_reg;
    elapsed_next    = (elapsed_reg == COUNT_MAX) ? COUNT_MAX : elapsed_reg + 1'b1;

    if (start) begin
      running_next = 1'b1;
      waiting_next = 1'b0;
      first_next   = 1'b0;
      kind_next    = FIRST_KIND;
      addr_next    = {ADDR_W{1'b0}};
      elapsed_next = {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end

    if (taken) waiting_next = 1'b1;

    if (answered) begin
      waiting_next = 1'b0;
      if (!last_of_kind) begin
        addr_next = addr_reg + 1'b1;
      end else begin
        kind_next = next_kind[kind_reg];
        addr_next = {ADDR_W{1'b0}};
      end
    end

    if (pass_end) begin
      running_next    = 1'b0;
      pass_ticks_next = elapsed_reg;
      passes_next     = passes_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg    <= 1'b0;
      waiting_reg    <= 1'b0;
      first_reg      <= 1'b1;
      kind_reg       <= {KIND_W{1'b0}};
      addr_reg       <= {ADDR_W{1'b0}};
      elapsed_reg    <= {COUNT_W{1'b0}};
      pass_ticks_reg <= {COUNT_W{1'b0}};
      passes_reg     <= {COUNT_W{1'b0}};
    end else begin
      running_reg    <= running_next;
      waiting_reg    <= waiting_next;
      first_reg      <= first_next;
      kind_reg       <= kind_next;
      addr_reg       <= addr_next;
      elapsed_reg    <= elapsed_next;
      pass_ticks_reg <= pass_ticks_next;
      passes_reg     <= passes_next;
    end
  end

  // ---- Outputs -------------------------------------------------------------

  assign scrub_req_valid = request ? kind_select : {KINDS{1'b0}};
  assign scrub_req_addr = addr_reg;
  assign scrub_req_pending = running_reg ? kind_select : {KINDS{1'b0}};

  assign scrub_pass_pulse = start;
  assign scrub_slow_pulse = running_reg && elapsed_reg == SLOW_MARK;
  assign pass_ticks = pass_ticks_reg;
  assign passes = passes_reg;

  assign result_valid         = answered && |((scrub_rsp_corrected | scrub_rsp_uncorrectable) & kind_select);
  assign result_kind = kind_reg;
  assign result_addr = addr_reg;
  assign result_uncorrectable = |(scrub_rsp_uncorrectable & kind_select);

  assign slow_end_valid = pass_end && elapsed_reg > SLOW_TICKS;
  assign slow_end_arg = elapsed_reg[COUNT_W-1:COUNT_W-`BRN_LOG_ARG_W];

endmodule
