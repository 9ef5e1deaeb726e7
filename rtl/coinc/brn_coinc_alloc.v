// ============================================================================
// brn_coinc_alloc.v : slot select, allocation and age order
// ============================================================================

`include "brn_defs.vh"

module brn_coinc_alloc #(
    parameter NUM_SLOTS = 16
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [          `BRN_NUM_LANES-1:0] p2_valid,
    input  wire [NUM_SLOTS*`BRN_NUM_LANES-1:0] p2_hit_flat,
    input  wire [          `BRN_NUM_LANES-1:0] p2_tracker_hit,
    input  wire [          `BRN_NUM_LANES-1:0] p2_bypass_hit,
    input  wire [               NUM_SLOTS-1:0] slot_open,
    input  wire [               NUM_SLOTS-1:0] slot_free,
    input  wire [               NUM_SLOTS-1:0] slot_live,
    input  wire                                tracker_open,
    input  wire                                tracker_free,
    output wire [NUM_SLOTS*`BRN_NUM_LANES-1:0] join_flat,
    output wire [               NUM_SLOTS-1:0] alloc_onehot,
    output wire [          `BRN_NUM_LANES-1:0] open_lanes,
    output wire [          `BRN_NUM_LANES-1:0] tracker_join,
    output wire                                tracker_open_now,
    output wire [     NUM_SLOTS*NUM_SLOTS-1:0] older_flat
);

  localparam NUM_LANES = `BRN_NUM_LANES;

  // ---- Bypass of the previous tick's opening -------------------------------

  wire                 alloc_valid;
  reg                  prev_alloc_reg;
  reg  [NUM_SLOTS-1:0] prev_alloc_onehot_reg;
  reg                  prev_tracker_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_alloc_reg        <= 1'b0;
      prev_tracker_open_reg <= 1'b0;
    end else begin
      prev_alloc_reg        <= alloc_valid;
      prev_tracker_open_reg <= tracker_open_now;
    end
  end

  always @(posedge clk) begin
    prev_alloc_onehot_reg <= alloc_onehot;
  end

  // ---- Select per lane -----------------------------------------------------

  wire [NUM_LANES-1:0] slot_any;
  wire [NUM_LANES-1:0] tracker_any;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      // The slot opened in the previous tick was not open when P1 compared
      wire [NUM_SLOTS-1:0] bypass = (p2_bypass_hit[lane] && prev_alloc_reg) ?
          prev_alloc_onehot_reg : {NUM_SLOTS{1'b0}};
      wire [NUM_SLOTS-1:0] hit = (p2_hit_flat[lane*NUM_SLOTS+:NUM_SLOTS] | bypass) & slot_open &
          {NUM_SLOTS{p2_valid[lane]}};
      wire [NUM_SLOTS-1:0] grant;

      brn_coinc_oldest #(
          .NUM_SLOTS(NUM_SLOTS)
      ) u_oldest (
          .request   (hit),
          .older_flat(older_flat),
          .grant     (grant)
      );

      assign join_flat[lane*NUM_SLOTS+:NUM_SLOTS] = grant;
      assign slot_any[lane] = |hit;
      assign tracker_any[lane] = (p2_tracker_hit[lane] && tracker_open) ||
          (p2_bypass_hit[lane] && prev_tracker_open_reg);
    end
  endgenerate

  // Slots first, then the tracker, and the rest open one event together
  assign tracker_join = p2_valid & ~slot_any & tracker_any;
  assign open_lanes   = p2_valid & ~slot_any & ~tracker_any;

  // ---- Allocation ----------------------------------------------------------

  wire any_opener = |open_lanes;
  wire free_any = |slot_free;
  wire [NUM_SLOTS-1:0] lowest_free = slot_free & (~slot_free + 1'b1);

  assign alloc_valid = any_opener && free_any;
  assign alloc_onehot = alloc_valid ? lowest_free : {NUM_SLOTS{1'b0}};
  assign tracker_open_now = any_opener && !free_any && tracker_free;

  // ---- Age order -----------------------------------------------------------

  // One register per pair of slots holds which of the two is older, so the order
  // is a complete and antisymmetric relation even after an upset. A new slot is
  // younger than every slot held now. Rows and columns of free slots go stale and
  // are rewritten when the slot is allocated again, so the matrix needs no reset.
  wire [NUM_SLOTS*NUM_SLOTS-1:0] pair_older;
  wire                           unused_pair_older = ^pair_older;

  genvar row;
  genvar column;
  generate
    for (row = 0; row < NUM_SLOTS; row = row + 1) begin : g_row
      for (column = 0; column < NUM_SLOTS; column = column + 1) begin : g_column
        if (row < column) begin : g_pair
          reg older_reg;
          always @(posedge clk) begin
            if (alloc_onehot[column]) older_reg <= slot_live[row];
            else if (alloc_onehot[row]) older_reg <= !slot_live[column];
          end
          assign pair_older[row*NUM_SLOTS+column] = older_reg;
          assign older_flat[row*NUM_SLOTS+column] = older_reg;
        end else if (row > column) begin : g_mirror
          assign pair_older[row*NUM_SLOTS+column] = 1'b0;
          assign older_flat[row*NUM_SLOTS+column] = !pair_older[column*NUM_SLOTS+row];
        end else begin : g_diagonal
          assign pair_older[row*NUM_SLOTS+column] = 1'b0;
          assign older_flat[row*NUM_SLOTS+column] = 1'b0;
        end
      end
    end
  endgenerate

endmodule
