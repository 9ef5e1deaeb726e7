// ============================================================================
// conservation_formal.sv : proof harness, triggers retired once at two channels
// ============================================================================

`include "brn_defs.vh"

module conservation_formal (
    input logic                         clk,
    input logic                         rst_n,
    input logic [                  1:0] bank_usable,
    input logic                         cfg_wr_valid,
    input logic                         cfg_wr_bank,
    input logic [ `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input logic [  `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input logic [  `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    input logic                         front_trigger,
    input logic                         back_trigger,
    input logic                         cur_parity,
    input logic                         cur_bank,
    input logic [                  1:0] result_valid,
    input logic [       `BRN_TAG_W-1:0] result_tag_front,
    input logic [       `BRN_TAG_W-1:0] result_tag_back,
    input logic [    `BRN_HEIGHT_W-1:0] result_height,
    input logic [                  1:0] result_pileup,
    input logic [                  1:0] result_settle,
    input logic                         m_evt_ready,
    input logic                         m_fate_ready,
    input logic                         m_log_ready,
    input logic                         hk_snapshot_pulse,
    input logic                         scrub_valid,
    input logic [`BRN_SCRUB_ADDR_W-1:0] scrub_addr
);

  localparam int LATENCY = 4;
  localparam int LANES = `BRN_NUM_LANES;
  localparam int TAG_W = `BRN_TAG_W;

  // The two channels: channel 0 (F1 pad 0, lane 0) and channel 8 (F2 pad 2, lane 2)
  // share ADC slot 0, so both can trigger in one tick.
  localparam int FRONT_LANE = 0;
  localparam int BACK_LANE = 2;

  // ---- Time ------------------------------------------------------------------

  logic [`BRN_TICK_W-1:0] local_tick;
  logic [`BRN_LANE_W-1:0] slot;

  always_ff @(posedge clk) begin
    if (!rst_n) local_tick <= '0;
    else local_tick <= local_tick + 1'b1;
  end

  assign slot = local_tick[1:0];

  // ---- Inputs of the two channels --------------------------------------------

  wire [`BRN_TICK_W-1:0] trigger_time = local_tick - LATENCY;
  wire [TAG_W-1:0] trigger_tag = {cur_bank, cur_parity, trigger_time};

  logic [LANES-1:0] trig_valid;
  logic [LANES-1:0] pk_valid;
  logic [LANES*`BRN_CHANNEL_W-1:0] pk_channel;
  logic [LANES*TAG_W-1:0] pk_tag;
  logic [LANES*`BRN_HEIGHT_W-1:0] pk_height;
  logic [LANES-1:0] pk_pileup;
  logic [LANES-1:0] pk_settle;

  always_comb begin
    trig_valid = '0;
    trig_valid[FRONT_LANE] = front_trigger && slot == 2'd0;
    trig_valid[BACK_LANE] = back_trigger && slot == 2'd0;
    pk_valid = '0;
    pk_valid[FRONT_LANE] = result_valid[0];
    pk_valid[BACK_LANE] = result_valid[1];
    pk_channel = '0;
    pk_channel[FRONT_LANE*`BRN_CHANNEL_W+:`BRN_CHANNEL_W] = 4'd0;
    pk_channel[BACK_LANE*`BRN_CHANNEL_W+:`BRN_CHANNEL_W] = 4'd8;
    pk_tag = '0;
    pk_tag[FRONT_LANE*TAG_W+:TAG_W] = result_tag_front;
    pk_tag[BACK_LANE*TAG_W+:TAG_W] = result_tag_back;
    pk_height = {LANES{result_height}};
    pk_pileup = '0;
    pk_pileup[FRONT_LANE] = result_pileup[0];
    pk_pileup[BACK_LANE] = result_pileup[1];
    pk_settle = '0;
    pk_settle[FRONT_LANE] = result_settle[0];
    pk_settle[BACK_LANE] = result_settle[1];
  end

  // A shaper result comes at least 17 ticks after its trigger reached the coincidence
  // unit. Results for no trigger at all are allowed and must be dropped.
  wire [`BRN_TICK_W-1:0] result_limit = trigger_time - 17;
  wire [`BRN_TICK_W-1:0] front_age = result_limit - result_tag_front[`BRN_TAG_TIME];
  wire [`BRN_TICK_W-1:0] back_age = result_limit - result_tag_back[`BRN_TAG_TIME];

  always_comb begin
    if (result_valid[0]) assume (!front_age[`BRN_TICK_W-1]);
    if (result_valid[1]) assume (!back_age[`BRN_TICK_W-1]);
  end

  // ---- Unit ------------------------------------------------------------------

  logic                    m_evt_valid;
  logic [`BRN_EVENT_W-1:0] m_evt_data;
  logic                    m_fate_valid;
  logic [ `BRN_FATE_W-1:0] m_fate_data;
  logic                    created_valid;
  logic                    created_parity;
  logic                    created_deadtime;
  logic [             1:0] holds_parity;

  brn_coinc #(
      .INGRESS_LATENCY(LATENCY)
  ) u_coinc (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .local_tick             (local_tick),
      .bank_usable            (bank_usable),
      .cfg_wr_valid           (cfg_wr_valid),
      .cfg_wr_ready           (),
      .cfg_wr_bank            (cfg_wr_bank),
      .cfg_wr_table           (cfg_wr_table),
      .cfg_wr_addr            (cfg_wr_addr),
      .cfg_wr_data            (cfg_wr_data),
      .trig_valid             (trig_valid),
      .trig_slot              (slot),
      .trig_tag               (trigger_tag),
      .pk_valid               (pk_valid),
      .pk_channel             (pk_channel),
      .pk_tag                 (pk_tag),
      .pk_height              (pk_height),
      .pk_pileup              (pk_pileup),
      .pk_settle              (pk_settle),
      .m_evt_valid            (m_evt_valid),
      .m_evt_ready            (m_evt_ready),
      .m_evt_data             (m_evt_data),
      .m_fate_valid           (m_fate_valid),
      .m_fate_ready           (m_fate_ready),
      .m_fate_data            (m_fate_data),
      .created_valid          (created_valid),
      .created_parity         (created_parity),
      .created_deadtime       (created_deadtime),
      .holds_parity           (holds_parity),
      .hk_snapshot_pulse      (hk_snapshot_pulse),
      .slot_high_water        (),
      .m_log_valid            (),
      .m_log_ready            (m_log_ready),
      .m_log_data             (),
      .log_drop_pulse         (),
      .init_done              (),
      .s_scrub_valid          (scrub_valid),
      .s_scrub_ready          (),
      .s_scrub_addr           (scrub_addr),
      .scrub_rsp_valid        (),
      .scrub_rsp_corrected    (),
      .scrub_rsp_uncorrectable(),
      .fn_corrected           (),
      .fn_uncorrectable       (),
      .param_ue               ()
  );

  // ---- Reset in the first cycle ----------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ---- Created and retired triggers per parity -------------------------------

  // A trigger is retired by a fate other than NOCOINC, by a classified event on
  // the feature link, or at once as overflow-tracker dead time.
  wire fate_taken = m_fate_valid && m_fate_ready &&
      m_fate_data[`BRN_FATE_W-2:0] != `BRN_CNT_NOCOINC;
  wire fate_parity = m_fate_data[`BRN_FATE_W-1];
  wire event_taken = m_evt_valid && m_evt_ready;
  wire event_parity = m_evt_data[`BRN_TAG_PARITY];

  logic signed [9:0] open_count[2];

  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    wire created = created_valid && created_parity == parity;
    wire retired_fate = fate_taken && fate_parity == parity;
    wire retired_event = event_taken && event_parity == parity;
    wire retired_dead = created && created_deadtime;

    always_ff @(posedge clk) begin
      if (!rst_n) open_count[parity] <= '0;
      else begin
        open_count[parity] <= open_count[parity] + 10'(created) - 10'(retired_fate) -
            10'(retired_event) - 10'(retired_dead);
      end
    end

    // No trigger is retired twice or without being created, and none is left
    // behind once the unit holds nothing of its parity.
    always_comb begin
      if (started && rst_n) begin
        assert (open_count[parity] >= 0);
        if (!holds_parity[parity]) assert (open_count[parity] == 0);
      end
    end
  end

  // ---- Induction helpers -----------------------------------------------------

  // Open triggers sit in decided slots (an event, or a fate other than NOCOINC) and in
  // the tracker reload count, less a created pulse that the count has not taken yet.
  localparam int SLOTS = 16;
  localparam logic [1:0] FATE_NOCOINC = 2'd3;

  logic [SLOTS-1:0] holding[2];

  for (genvar index = 0; index < SLOTS; index++) begin : g_slot
    wire [2:0] state = u_coinc.g_slot[index].u_slot.state_reg;
    wire slot_parity = u_coinc.g_slot[index].u_slot.tag_reg[`BRN_TAG_PARITY];
    wire decided = u_coinc.g_slot[index].u_slot.is_event ||
        (u_coinc.g_slot[index].u_slot.is_fate && u_coinc.g_slot[index].u_slot.fate_reg != FATE_NOCOINC);
    assign holding[0][index] = decided && !slot_parity;
    assign holding[1][index] = decided && slot_parity;

    always_comb begin
      if (started && rst_n) assert (state <= 3'd5);
    end
  end

  for (genvar parity = 0; parity < 2; parity++) begin : g_held
    wire pending = u_coinc.u_close.created_valid && u_coinc.u_close.created_parity == parity &&
        !u_coinc.u_close.created_deadtime;
    wire signed [9:0] held = 10'($countones(
        holding[parity]
    )) + 10'(u_coinc.u_out.reload_count[parity]) - 10'(pending);

    always_comb begin
      if (started && rst_n) assert (open_count[parity] == held);
    end
  end

  // The close pipeline carries at most one slot, and that slot waits in its lookup
  logic [SLOTS-1:0] lookup;
  wire [SLOTS-1:0] c1_slot = SLOTS'(1) << u_coinc.u_close.c1_slot;
  wire [SLOTS-1:0] c2_slot = SLOTS'(1) << u_coinc.u_close.c2_slot;

  for (genvar index = 0; index < SLOTS; index++) begin : g_lookup
    assign lookup[index] = u_coinc.g_slot[index].u_slot.state_reg == 3'd3;
  end

  always_comb begin
    if (started && rst_n) begin
      if (u_coinc.u_close.c1_valid && !u_coinc.u_close.c1_tracker) begin
        assert ((c1_slot & lookup) == c1_slot);
      end
      if (u_coinc.u_close.c2_valid && !u_coinc.u_close.c2_tracker) begin
        assert ((c2_slot & lookup) == c2_slot);
      end
      if (u_coinc.u_close.c1_valid && !u_coinc.u_close.c1_tracker &&
          u_coinc.u_close.c2_valid && !u_coinc.u_close.c2_tracker)
        assert ((c1_slot & c2_slot) == '0);
    end
  end

  // A slot in its lookup is carried by the stage that matches its lookup tick count
  for (genvar index = 0; index < SLOTS; index++) begin : g_lookup_ticks
    wire [1:0] ticks = u_coinc.g_slot[index].u_slot.lookup_ticks_reg;
    wire in_c1 = u_coinc.u_close.c1_valid && !u_coinc.u_close.c1_tracker &&
        c1_slot[index];
    wire in_c2 = u_coinc.u_close.c2_valid && !u_coinc.u_close.c2_tracker &&
        c2_slot[index];

    always_comb begin
      if (started && rst_n && lookup[index]) assert ((in_c1 && ticks == 2'd0) || (in_c2 && ticks == 2'd1));
    end
  end

  // ---- Slot views ------------------------------------------------------------

  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] parity_of;
  logic [SLOTS-1:0] is_event;
  logic [SLOTS-1:0] is_fate;
  logic [1:0] fate_of[SLOTS];

  for (genvar index = 0; index < SLOTS; index++) begin : g_view
    assign live[index] = u_coinc.g_slot[index].u_slot.state_reg != 3'd0;
    assign parity_of[index] = u_coinc.g_slot[index].u_slot.tag_reg[`BRN_TAG_PARITY];
    assign is_event[index] = u_coinc.g_slot[index].u_slot.is_event;
    assign is_fate[index] = u_coinc.g_slot[index].u_slot.is_fate;
    assign fate_of[index] = u_coinc.g_slot[index].u_slot.fate_reg;
  end

  // ---- Close pipeline parity -------------------------------------------------

  always_comb begin
    if (started && rst_n) begin
      if (u_coinc.u_close.c1_valid && !u_coinc.u_close.c1_tracker)
        assert ((c1_slot & parity_of) ==
                (u_coinc.u_close.c1_parity ? c1_slot : '0));
      if (u_coinc.u_close.c2_valid && !u_coinc.u_close.c2_tracker)
        assert ((c2_slot & parity_of) ==
                (u_coinc.u_close.c2_parity ? c2_slot : '0));
    end
  end

  // ---- Age order -------------------------------------------------------------

  // The oldest-first grants pick exactly one slot only while the age matrix is a strict
  // total order over the live slots, so both halves of that are asserted.
  wire [SLOTS*SLOTS-1:0] older = u_coinc.older_flat;

  for (genvar row = 0; row < SLOTS; row++) begin : g_order_row
    for (genvar column = 0; column < SLOTS; column++) begin : g_order_column
      if (row != column) begin : g_pair
        always_comb begin
          if (started && rst_n && live[row] && live[column]) begin
            assert (older[row*SLOTS+column] != older[column*SLOTS+row]);
            if (older[row*SLOTS+column])
              assert ((older[column*SLOTS+:SLOTS] & live & ~older[row*SLOTS+:SLOTS]) == '0);
          end
        end
      end
    end
  end

  // ---- Output registers ------------------------------------------------------

  wire [SLOTS-1:0] evt_slot = u_coinc.u_out.evt_slot;
  wire fate_valid = u_coinc.u_out.fate_valid;
  wire fate_tracker = u_coinc.u_out.fate_tracker;
  wire [SLOTS-1:0] fate_slot = u_coinc.u_out.fate_slot;
  wire [`BRN_FATE_W-1:0] fate_data = u_coinc.u_out.fate_data;
  wire [3:0] reload_count[2];

  assign reload_count[0] = u_coinc.u_out.reload_count[0];
  assign reload_count[1] = u_coinc.u_out.reload_count[1];

  function automatic logic [`BRN_FATE_W-2:0] counter_of(input logic [1:0] fate);
    case (fate)
      2'd0:    return `BRN_CNT_RELOAD;
      2'd1:    return `BRN_CNT_VETO;
      2'd2:    return `BRN_CNT_PILEUP;
      default: return `BRN_CNT_NOCOINC;
    endcase
  endfunction

  always_comb begin
    if (started && rst_n) begin
      assert ($countones(evt_slot) <= 1);
      assert ((evt_slot & ~is_event) == '0);

      if (!fate_valid) begin
        assert (!fate_tracker && fate_slot == '0);
      end else if (fate_tracker) begin
        assert (fate_slot == '0);
        assert (fate_data[`BRN_FATE_W-2:0] == `BRN_CNT_RELOAD);
        assert (reload_count[fate_data[`BRN_FATE_W-1]] != 4'd0);
      end else begin
        assert ($countones(fate_slot) == 1);
        assert ((fate_slot & ~is_fate) == '0);
      end
    end
  end

  for (genvar index = 0; index < SLOTS; index++) begin : g_fate_data
    always_comb begin
      if (started && rst_n && fate_valid && !fate_tracker && fate_slot[index])
        assert (fate_data == {parity_of[index], counter_of(fate_of[index])});
    end
  end

  // ---- Tracker reload count --------------------------------------------------

  // The count is below 12 when a record is issued, and two more may be in the
  // lookup, so it never wraps.
  wire [3:0] in_lookup = 4'(u_coinc.u_close.c1_valid && u_coinc.u_close.c1_tracker) +
      4'(u_coinc.u_close.c2_valid && u_coinc.u_close.c2_tracker);

  always_comb begin
    if (started && rst_n) begin
      assert (5'(reload_count[0]) + 5'(in_lookup) <= 5'd14);
      assert (5'(reload_count[1]) + 5'(in_lookup) <= 5'd14);
    end
  end

endmodule
