// ============================================================================
// brn_scrub_count.v : saturating error counts per memory kind
// ============================================================================

`include "brn_defs.vh"

module brn_scrub_count (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire [                 `BRN_NUM_MEM_KINDS-1:0] scrub_rsp_valid,
    input  wire [                 `BRN_NUM_MEM_KINDS-1:0] scrub_rsp_corrected,
    input  wire [                 `BRN_NUM_MEM_KINDS-1:0] scrub_rsp_uncorrectable,
    input  wire [`BRN_ERR_COUNT_W*`BRN_NUM_MEM_KINDS-1:0] mem_fn_corrected,
    input  wire [`BRN_ERR_COUNT_W*`BRN_NUM_MEM_KINDS-1:0] mem_fn_uncorrectable,
    output wire [                                   31:0] scrub_status,
    output wire [              32*`BRN_NUM_MEM_KINDS-1:0] mem_err_counts
);

  localparam KINDS = `BRN_NUM_MEM_KINDS;
  localparam FN_W = `BRN_ERR_COUNT_W;
  localparam INC_W = FN_W + 1;
  localparam TOTAL_W = INC_W + 4;
  localparam FIELD_W = 16;
  localparam [FIELD_W-1:0] FIELD_MAX = {FIELD_W{1'b1}};

  // Two-field saturating add, corrected in the low half
  function [2*FIELD_W-1:0] add_saturating;
    input [2*FIELD_W-1:0] count;
    input [TOTAL_W-1:0] corrected;
    input [TOTAL_W-1:0] uncorrectable;
    reg [FIELD_W:0] low;
    reg [FIELD_W:0] high;
    begin
      low = {1'b0, count[FIELD_W-1:0]} + {{(FIELD_W + 1 - TOTAL_W) {1'b0}}, corrected};
      high = {1'b0, count[2*FIELD_W-1:FIELD_W]} + {{(FIELD_W + 1 - TOTAL_W) {1'b0}}, uncorrectable};
      add_saturating = {
        high[FIELD_W] ? FIELD_MAX : high[FIELD_W-1:0], low[FIELD_W] ? FIELD_MAX : low[FIELD_W-1:0]
      };
    end
  endfunction

  // ---- Stage 1: inputs -----------------------------------------------------

  // Every stage is counted exactly once, so the stages live in triplicated registers too
  localparam INPUTS_W = 2 * KINDS + 2 * FN_W * KINDS;

  wire [INPUTS_W-1:0] inputs_next = {
    scrub_rsp_valid & scrub_rsp_corrected,
    scrub_rsp_valid & scrub_rsp_uncorrectable,
    mem_fn_corrected,
    mem_fn_uncorrectable
  };
  wire [INPUTS_W-1:0] inputs_q;
  wire [KINDS-1:0] scrub_corrected;
  wire [KINDS-1:0] scrub_uncorrectable;
  wire [FN_W*KINDS-1:0] fn_corrected;
  wire [FN_W*KINDS-1:0] fn_uncorrectable;

  /* verilator lint_off PINCONNECTEMPTY */
  brn_tmr_reg #(
      .WIDTH(INPUTS_W)
  ) u_inputs (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (inputs_next),
      .q       (inputs_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {scrub_corrected, scrub_uncorrectable, fn_corrected, fn_uncorrectable} = inputs_q;

  // ---- Stage 2: increments -------------------------------------------------

  localparam INCREMENTS_W = 2 * INC_W * KINDS + 2 * TOTAL_W;

  reg     [ INC_W*KINDS-1:0] inc_corrected;
  reg     [ INC_W*KINDS-1:0] inc_uncorrectable;
  reg     [     TOTAL_W-1:0] total_corrected;
  reg     [     TOTAL_W-1:0] total_uncorrectable;
  wire    [INCREMENTS_W-1:0] increments_q;
  wire    [ INC_W*KINDS-1:0] inc_corrected_q;
  wire    [ INC_W*KINDS-1:0] inc_uncorrectable_q;
  wire    [     TOTAL_W-1:0] total_corrected_q;
  wire    [     TOTAL_W-1:0] total_uncorrectable_q;

  integer                    index;
  always @* begin
    total_corrected     = {TOTAL_W{1'b0}};
    total_uncorrectable = {TOTAL_W{1'b0}};
    for (index = 0; index < KINDS; index = index + 1) begin
      inc_corrected[INC_W*index+:INC_W] =
          {1'b0, fn_corrected[FN_W*index+:FN_W]} + {{FN_W{1'b0}}, scrub_corrected[index]};
      inc_uncorrectable[INC_W*index+:INC_W] =
          {1'b0, fn_uncorrectable[FN_W*index+:FN_W]} + {{FN_W{1'b0}}, scrub_uncorrectable[index]};
      total_corrected = total_corrected + {{(TOTAL_W - INC_W) {1'b0}}, inc_corrected[INC_W*index+:INC_W]};
      total_uncorrectable = total_uncorrectable +
          {{(TOTAL_W - INC_W) {1'b0}}, inc_uncorrectable[INC_W*index+:INC_W]};
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  brn_tmr_reg #(
      .WIDTH(INCREMENTS_W)
  ) u_increments (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({inc_corrected, inc_uncorrectable, total_corrected, total_uncorrectable}),
      .q       (increments_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {inc_corrected_q, inc_uncorrectable_q, total_corrected_q, total_uncorrectable_q} =
      increments_q;

  // ---- Stage 3: counts -----------------------------------------------------

  // The counts are telemetered, so they live in triplicated registers
  localparam COUNTS_W = 32 * KINDS + 32;

  wire    [COUNTS_W-1:0] counts_q;
  reg     [COUNTS_W-1:0] counts_next;
  integer                kind;

  always @* begin
    counts_next[31:0] = add_saturating(counts_q[31:0], total_corrected_q, total_uncorrectable_q);
    for (kind = 0; kind < KINDS; kind = kind + 1)
    counts_next[32+32*kind+:32] = add_saturating(
      counts_q[32+32*kind+:32],
      {
        {(TOTAL_W - INC_W) {1'b0}}, inc_corrected_q[INC_W*kind+:INC_W]
      },
      {
        {(TOTAL_W - INC_W) {1'b0}}, inc_uncorrectable_q[INC_W*kind+:INC_W]
      }
    );
  end

  /* verilator lint_off PINCONNECTEMPTY */
  brn_tmr_reg #(
      .WIDTH(COUNTS_W)
  ) u_counts (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (counts_next),
      .q       (counts_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign scrub_status   = counts_q[31:0];
  assign mem_err_counts = counts_q[COUNTS_W-1:32];

endmodule
