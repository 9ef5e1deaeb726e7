// ============================================================================
// brn_hist_pending.v : per-parity pending counts for the counter memory
// ============================================================================

`include "brn_defs.vh"

module brn_hist_pending #(
    parameter PENDING_W = 10
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [    `BRN_NUM_LANES-1:0] trig_valid,
    input  wire [       `BRN_LANE_W-1:0] trig_slot,
    input  wire                          trig_parity,
    input  wire                          trig_accept,
    input  wire                          created_valid,
    input  wire                          created_parity,
    input  wire                          created_deadtime,
    input  wire                          created_accept,
    input  wire                          raw_cnt_valid,
    input  wire                          raw_cnt_parity,
    input  wire                          raw_cnt_sent,
    input  wire                          raw_cnt_accept,
    input  wire                          take,
    output wire                          pick_valid,
    output wire                          pick_parity,
    output reg  [`BRN_COUNTER_IDX_W-1:0] pick_counter,
    output wire [         PENDING_W-1:0] pick_amount,
    output wire                          pick_fate,
    output wire [                   1:0] pending_parity
);

  // Entry f holds parity f[0] and kind f[5:1]: 0 to 15 singles of that
  // channel, 16 triggers created, 17 overflow-tracker dead time, 18 raw events
  // sent, 19 raw events dropped.
  localparam KINDS = 20;
  localparam ENTRIES = 2 * KINDS;
  localparam INDEX_W = 6;
  localparam integer KIND_TRIGGER = 16;
  localparam integer KIND_DEADTIME = 17;
  localparam integer KIND_RAW_SENT = 18;
  localparam integer KIND_RAW_DROPPED = 19;
  localparam [4:0] KIND_DEADTIME_CODE = KIND_DEADTIME[4:0];
  localparam [4:0] KIND_TRIGGER_CODE = KIND_TRIGGER[4:0];
  localparam [4:0] KIND_RAW_SENT_CODE = KIND_RAW_SENT[4:0];
  localparam [4:0] KIND_RAW_DROPPED_CODE = KIND_RAW_DROPPED[4:0];

  reg  [PENDING_W-1:0] count_reg       [0:ENTRIES-1];
  reg  [  INDEX_W-1:0] pick_index_reg;
  reg  [  INDEX_W-1:0] pick_index_next;
  reg                  pick_valid_reg;
  reg                  pick_valid_next;

  wire [  ENTRIES-1:0] nonzero;
  wire [  ENTRIES-1:0] arrive;

  genvar entry;

  // ---- Counts ----------------------------------------------------------------

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam integer KIND = entry / 2;
      localparam integer PARITY = entry % 2;

      if (KIND < `BRN_NUM_CHANNELS) begin : g_singles
        localparam integer LANE = KIND / `BRN_NUM_LANES;
        localparam integer SLOT = KIND % `BRN_NUM_LANES;
        assign arrive[entry] = trig_accept && (trig_parity == PARITY[0]) && trig_valid[LANE] &&
            (trig_slot == SLOT[`BRN_LANE_W-1:0]);
      end else if (KIND == KIND_TRIGGER) begin : g_trigger
        assign arrive[entry] = created_valid && created_accept && (created_parity == PARITY[0]);
      end else if (KIND == KIND_DEADTIME) begin : g_deadtime
        assign arrive[entry] = created_valid && created_accept && created_deadtime &&
            (created_parity == PARITY[0]);
      end else begin : g_raw
        assign arrive[entry] = raw_cnt_valid && raw_cnt_accept && (raw_cnt_parity == PARITY[0]) &&
            (raw_cnt_sent == (KIND == KIND_RAW_SENT));
      end

      wire taken = take && (pick_index_reg == entry);

      always @(posedge clk) begin
        if (!rst_n) count_reg[entry] <= {PENDING_W{1'b0}};
        else
          count_reg[entry] <= (taken ? {PENDING_W{1'b0}} : count_reg[entry]) +
            {{(PENDING_W - 1) {1'b0}}, arrive[entry]};
      end

      assign nonzero[entry] = (count_reg[entry] != {PENDING_W{1'b0}});
    end
  endgenerate

  // ---- Round-robin pick ------------------------------------------------------

  // The pick is registered one tick ahead of the grant. The entry just taken is
  // left out of the search, so it is served again only after every other one.
  reg     [ENTRIES-1:0] search;
  reg                   found_above;
  reg                   found_any;
  reg     [INDEX_W-1:0] first_above;
  reg     [INDEX_W-1:0] first_any;
  integer               index;

  always @* begin
    for (index = 0; index < ENTRIES; index = index + 1)
    search[index] = nonzero[index] && !(pick_valid_reg && (pick_index_reg == index[INDEX_W-1:0]));

    found_above = 1'b0;
    found_any   = 1'b0;
    first_above = {INDEX_W{1'b0}};
    first_any   = {INDEX_W{1'b0}};
    for (index = ENTRIES - 1; index >= 0; index = index - 1) begin
      if (search[index]) begin
        found_any = 1'b1;
        first_any = index[INDEX_W-1:0];
        if (index > pick_index_reg) begin
          found_above = 1'b1;
          first_above = index[INDEX_W-1:0];
        end
      end
    end
  end

  always @* begin
    pick_valid_next = pick_valid_reg;
    pick_index_next = pick_index_reg;
    if (!pick_valid_reg || take) begin
      pick_valid_next = found_any;
      pick_index_next = found_above ? first_above : first_any;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_index_reg <= {INDEX_W{1'b0}};
    end else begin
      pick_valid_reg <= pick_valid_next;
      pick_index_reg <= pick_index_next;
    end
  end

  // ---- Picked entry ----------------------------------------------------------

  wire [4:0] pick_kind = pick_index_reg[INDEX_W-1:1];
  reg [PENDING_W-1:0] picked_count;

  // Indices past the last entry select nothing
  always @* begin
    picked_count = {PENDING_W{1'b0}};
    for (index = 0; index < ENTRIES; index = index + 1)
    if (pick_index_reg == index[INDEX_W-1:0]) picked_count = count_reg[index];
  end

  assign pick_valid  = pick_valid_reg;
  assign pick_parity = pick_index_reg[0];
  assign pick_amount = picked_count;
  assign pick_fate   = (pick_kind == KIND_DEADTIME_CODE);

  always @* begin
    if (pick_kind == KIND_TRIGGER_CODE) pick_counter = `BRN_CNT_TRIGGER;
    else if (pick_kind == KIND_DEADTIME_CODE) pick_counter = `BRN_CNT_DEADTIME;
    else if (pick_kind == KIND_RAW_SENT_CODE) pick_counter = `BRN_CNT_RAW_SENT;
    else if (pick_kind == KIND_RAW_DROPPED_CODE) pick_counter = `BRN_CNT_RAW_DROPPED;
    else pick_counter = `BRN_CNT_SINGLES0 + {2'b00, pick_kind[3:0]};
  end

  // ---- Per-parity summary ----------------------------------------------------

  reg [1:0] pending_any;

  always @* begin
    pending_any = 2'b00;
    for (index = 0; index < ENTRIES; index = index + 1)
    if (nonzero[index]) pending_any[index%2] = 1'b1;
  end

  assign pending_parity = pending_any;

endmodule
