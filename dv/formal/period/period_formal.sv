// ============================================================================
// period_formal.sv : proof harness, no period mixes images
// ============================================================================

`include "brn_defs.vh"

module period_formal (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         second_tick,
    input logic [      `BRN_TICK_W-1:0] local_tick,
    input logic [     `BRN_MTIME_W-1:0] mission_time,
    input logic [                  5:0] period_len,
    input logic [`BRN_NUM_CHANNELS-1:0] chan_active,
    input logic [                  1:0] half_free,
    input logic                         rec_wr_valid,
    input logic                         rec_wr_bank,
    input logic [    `BRN_SOURCE_W-1:0] rec_wr_source,
    input logic [   `BRN_VERSION_W-1:0] rec_wr_version,
    input logic                         rec_wr_intact,
    input logic                         rec_wr_bad,
    input logic                         activate_valid,
    input logic                         activate_bank,
    input logic                         activate_safe,
    input logic                         half_closed_valid,
    input logic                         half_closed_parity,
    input logic                         hdr_parity,
    input logic                         query_bank,
    input logic                         stage_request,
    input logic                         stage_go,
    input logic                         stage_end,
    input logic                         stage_good,
    input logic                         tag_now
);

  // ---- Period scheduler and bank release tracking ---------------------------

  logic                            cur_parity;
  logic                            cur_bank;
  logic                            processing_en;
  logic                            boundary_pulse;
  logic [   `BRN_PERIOD_NUM_W-1:0] period_num;
  logic                            swap_pending;
  logic                            deferred;
  logic [                     1:0] bank_usable;
  logic [       `BRN_SOURCE_W-1:0] cur_source;
  logic [                    19:0] bank0_record;
  logic [                    19:0] bank1_record;
  logic [`BRN_PERIOD_RECORD_W-1:0] hdr_record;
  logic [   `BRN_NUM_CHANNELS-1:0] hdr_chan_mask;
  logic                            defer_start;
  logic [      `BRN_LOG_ARG_W-1:0] defer_arg;
  logic                            activated;
  logic [      `BRN_LOG_ARG_W-1:0] activate_arg;
  logic                            safe_entered;
  logic                            activate_ready;
  logic [       `BRN_SOURCE_W-1:0] query_source;
  logic [      `BRN_VERSION_W-1:0] query_version;
  logic                            query_intact;
  logic                            shadow_released;
  logic                            staged_waiting;

  logic                            swap_set_reg;
  logic                            swap_clear_reg;
  logic                            target_reg;

  brn_sys_period u_period (
      .clk             (clk),
      .rst_n           (rst_n),
      .second_tick     (second_tick),
      .local_tick      (local_tick),
      .mission_time    (mission_time),
      .period_len      (period_len),
      .chan_active     (chan_active),
      .half_free       (half_free),
      .rec_wr_valid    (rec_wr_valid),
      .rec_wr_bank     (rec_wr_bank),
      .rec_wr_source   (rec_wr_source),
      .rec_wr_version  (rec_wr_version),
      .rec_wr_intact   (rec_wr_intact),
      .rec_wr_bad      (rec_wr_bad),
      .activate_valid  (activate_valid),
      .activate_ready  (activate_ready),
      .activate_bank   (activate_bank),
      .activate_safe   (activate_safe),
      .swap_set_valid  (swap_set_reg),
      .swap_clear_valid(swap_clear_reg),
      .cur_parity      (cur_parity),
      .cur_bank        (cur_bank),
      .processing_en   (processing_en),
      .boundary_pulse  (boundary_pulse),
      .period_num      (period_num),
      .swap_pending    (swap_pending),
      .deferred        (deferred),
      .bank_usable     (bank_usable),
      .cur_source      (cur_source),
      .bank0_record    (bank0_record),
      .bank1_record    (bank1_record),
      .hdr_parity      (hdr_parity),
      .hdr_record      (hdr_record),
      .hdr_chan_mask   (hdr_chan_mask),
      .defer_start     (defer_start),
      .defer_arg       (defer_arg),
      .activated       (activated),
      .activate_arg    (activate_arg),
      .safe_entered    (safe_entered)
  );

  // The engine's long-lived state runs on the free clock; every tick is enabled here
  brn_cfg_banks u_banks (
      .clk_free          (clk),
      .tick_en           (1'b1),
      .rst_n             (rst_n),
      .rec_valid         (rec_wr_valid),
      .rec_bank          (rec_wr_bank),
      .rec_source        (rec_wr_source),
      .rec_version       (rec_wr_version),
      .rec_intact        (rec_wr_intact),
      .rec_bad           (rec_wr_bad),
      .boundary_pulse    (boundary_pulse),
      .cur_parity        (cur_parity),
      .cur_bank          (cur_bank),
      .half_closed_valid (half_closed_valid),
      .half_closed_parity(half_closed_parity),
      .swap_set          (swap_set_reg),
      .swap_clear        (swap_clear_reg),
      .swap_bank         (target_reg),
      .query_bank        (query_bank),
      .query_source      (query_source),
      .query_version     (query_version),
      .query_intact      (query_intact),
      .query_bad         (),
      .records           (),
      .shadow_released   (shadow_released),
      .staged_waiting    (staged_waiting),
      .staged            (),
      .staged_bank       ()
  );

  // ---- Reset in the first cycle ----------------------------------------------

  logic started = 1'b0;
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    started    <= 1'b1;
    reset_seen <= rst_n;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ---- Histogram halves ------------------------------------------------------

  // A half is in use from the boundary that starts its period until the histogram
  // unit reports it closed, and free only when not in use.
  logic [1:0] active;
  logic [1:0] used_reg;

  assign active = {processing_en && cur_parity, processing_en && !cur_parity};

  always_ff @(posedge clk) begin
    if (!rst_n) used_reg <= 2'b00;
    else begin
      for (int half = 0; half < 2; half++) begin
        if (half_closed_valid && half_closed_parity == half) used_reg[half] <= 1'b0;
        else if (active[half]) used_reg[half] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (half_closed_valid) begin
        assume (used_reg[half_closed_parity] && !active[half_closed_parity]);
      end
      for (int half = 0; half < 2; half++) begin
        // The half a boundary starts may still show free in its boundary tick
        if (half_free[half]) begin
          assume (!used_reg[half] && (!active[half] || (boundary_pulse && cur_parity == half)));
        end
      end
      // Activation comes only from the boot, before any period runs, and stages after it
      if (activate_valid) assume (!processing_en);
      if (stage_request) assume (processing_en);
    end
  end

  // ---- Configuration engine stage sequence -----------------------------------

  // A stage clears the pending swap, waits for the shadow bank to be released,
  // writes it, and sets the swap if the image was good.
  localparam logic [1:0] STAGE_IDLE = 2'd0;
  localparam logic [1:0] STAGE_WAIT = 2'd1;
  localparam logic [1:0] STAGE_WRITE = 2'd2;

  logic [1:0] stage_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_reg      <= STAGE_IDLE;
      swap_set_reg   <= 1'b0;
      swap_clear_reg <= 1'b0;
      target_reg     <= 1'b0;
    end else begin
      swap_set_reg   <= 1'b0;
      swap_clear_reg <= 1'b0;
      case (stage_reg)
        STAGE_IDLE:
        if (stage_request) begin
          stage_reg      <= STAGE_WAIT;
          swap_clear_reg <= 1'b1;
        end
        STAGE_WAIT:
        if (stage_go && shadow_released) begin
          stage_reg  <= STAGE_WRITE;
          target_reg <= !cur_bank;
        end
        STAGE_WRITE:
        if (stage_end) begin
          stage_reg    <= STAGE_IDLE;
          swap_set_reg <= stage_good;
        end
        default: stage_reg <= STAGE_IDLE;
      endcase
    end
  end

  // ---- One tracked event -----------------------------------------------------

  // The event takes the tag {cur_bank, cur_parity} of the tick it enters, as the
  // ingress does, and its fate can be counted in its half until that half closes.
  logic tracked_reg;
  logic live_reg;
  logic tag_bank_reg;
  logic tag_parity_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg    <= 1'b0;
      live_reg       <= 1'b0;
      tag_bank_reg   <= 1'b0;
      tag_parity_reg <= 1'b0;
    end else if (!tracked_reg && tag_now && processing_en) begin
      tracked_reg    <= 1'b1;
      live_reg       <= 1'b1;
      tag_bank_reg   <= cur_bank;
      tag_parity_reg <= cur_parity;
    end else if (half_closed_valid && half_closed_parity == tag_parity_reg) begin
      live_reg <= 1'b0;
    end
  end

  // ---- Properties ------------------------------------------------------------

  logic [5:0] track;
  logic [1:0] track_open;
  logic [1:0] track_bank;

  assign track      = u_banks.track_q;
  assign track_open = track[1:0];
  assign track_bank = track[3:2];

  wire checking = rst_n && reset_seen;

  // A fate counted into a half comes from the bank recorded for that half's period
  always_comb begin
    if (checking && live_reg) begin
      assert (used_reg[tag_parity_reg] || active[tag_parity_reg]);
      assert (!used_reg[tag_parity_reg] || track_open[tag_parity_reg]);
      assert (!track_open[tag_parity_reg] || track_bank[tag_parity_reg] == tag_bank_reg);
      assert (!active[tag_parity_reg] || cur_bank == tag_bank_reg);
    end
  end

  // The bank a stage writes is used by no open period and does not come into force
  always_comb begin
    if (checking && stage_reg == STAGE_WRITE) begin
      assert (cur_bank != target_reg);
      assert (!(track_open[0] && track_bank[0] == target_reg));
      assert (!(track_open[1] && track_bank[1] == target_reg));
      assert (!(active[0] || active[1]) || cur_bank != target_reg);
    end
  end

  // An event still counts in its closing half after a swap, while the next stage
  // waits for that half to close.
  always_comb begin
    if (checking) begin
      cover (live_reg && !active[tag_parity_reg] && cur_bank != tag_bank_reg && stage_reg == STAGE_WAIT);
    end
  end

  // ---- Induction helpers -----------------------------------------------------

  always_comb begin
    if (checking) begin
      assert (used_reg == track_open);
      for (int half = 0; half < 2; half++) begin
        if (active[half] && track_open[half]) assert (track_bank[half] == cur_bank);
      end
      if (stage_reg != STAGE_IDLE && !swap_clear_reg) assert (!swap_pending);
      assert (stage_reg != 2'd3);
      if (stage_reg != STAGE_IDLE) assert (processing_en);
      if (stage_reg != STAGE_WAIT) assert (!swap_clear_reg);
      if (swap_set_reg) assert (stage_reg == STAGE_IDLE);
    end
  end

endmodule
