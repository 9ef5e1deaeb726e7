// ============================================================================
// brn_feat.v : gain, offset and energy sums of classified events
// ============================================================================

`include "brn_defs.vh"

module brn_feat (
    input  wire                         clk_free,
    input  wire                         rst_n,
    input  wire                         gate_request,
    output wire                         init_done,
    output wire                         busy,
    input  wire                         s_evt_valid,
    output wire                         s_evt_ready,
    // Bit 312, the pile-up flag, is always 0 on this link and only the checker reads it
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `BRN_EVENT_W-1:0] s_evt_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         m_feat_valid,
    input  wire                         m_feat_ready,
    output wire [ `BRN_FEAT_LINK_W-1:0] m_feat_data,
    output wire [                2-1:0] m_feat_table_ue,
    input  wire [`BRN_NUM_CHANNELS-1:0] chan_active,
    input  wire                         cfg_wr_valid,
    output wire                         cfg_wr_ready,
    input  wire                         cfg_wr_bank,
    input  wire [ `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [  `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [  `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    // Scrub client and error reports
    input  wire                         s_scrub_valid,
    output wire                         s_scrub_ready,
    input  wire [`BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                         scrub_rsp_valid,
    output wire                         scrub_rsp_corrected,
    output wire                         scrub_rsp_uncorrectable,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire [                  1:0] param_ue
);

  // ---- Clock gate --------------------------------------------------------------------

  // Held inside the unit, so its clock tree starts at the clk_free pin
  wire clk;

  brn_clock_gate u_gate (
      .clk     (clk_free),
      .enable  (gate_request),
      .force_on(!rst_n),
      .gclk    (clk)
  );

  // ---- Event fields ------------------------------------------------------------

  localparam TAG_W = `BRN_TAG_W;
  localparam CHANNELS = `BRN_NUM_CHANNELS;
  localparam HEIGHT_W = `BRN_HEIGHT_W;
  localparam PATTERN_W = `BRN_PATTERN_W;
  localparam ENERGY_W = `BRN_ENERGY_W;
  localparam GAINED = 14;
  localparam HIT_LSB = TAG_W;
  localparam PATTERN_LSB = HIT_LSB + CHANNELS;
  localparam HEIGHT_LSB = PATTERN_LSB + PATTERN_W;
  localparam [`BRN_CFG_ADDR_W-1:0] GAIN_WORDS = 13'd16;
  localparam [`BRN_CFG_ADDR_W-1:0] THERMO_WORDS = 13'd57;

  wire [    TAG_W-1:0] evt_tag = s_evt_data[TAG_W-1:0];
  wire [ CHANNELS-1:0] evt_hit = s_evt_data[HIT_LSB+:CHANNELS];
  wire [PATTERN_W-1:0] evt_pattern = s_evt_data[PATTERN_LSB+:PATTERN_W];

  // ---- Configuration writes ------------------------------------------------------

  wire                 gain_init_done;
  wire                 thermo_init_done;
  wire                 gain_wr_ready;
  wire                 thermo_wr_ready;
  wire                 gain_table = (cfg_wr_table == `BRN_TABLE_GAIN);
  wire                 thermo_table = (cfg_wr_table == `BRN_TABLE_THERMO);

  assign cfg_wr_ready = cfg_wr_valid &&
      ((gain_table && gain_init_done && gain_wr_ready) ||
       (thermo_table && thermo_init_done && thermo_wr_ready));

  // Words past the end of a table are accepted and dropped
  wire gain_write = cfg_wr_valid && gain_table && gain_init_done && (cfg_wr_addr < GAIN_WORDS);

  wire thermo_write = cfg_wr_valid && thermo_table && thermo_init_done &&
      (cfg_wr_addr < THERMO_WORDS);

  assign init_done = gain_init_done && thermo_init_done;

  // ---- Channel loop -----------------------------------------------------------------

  localparam [1:0] LOOP_IDLE = 2'd0;
  localparam [1:0] LOOP_READ = 2'd1;
  localparam [1:0] LOOP_DRAIN = 2'd2;

  reg  [                  1:0] loop_state_reg;
  reg  [                  1:0] loop_state_next;
  reg  [           GAINED-1:0] pending_reg;
  reg  [           GAINED-1:0] pending_next;
  reg  [CHANNELS*HEIGHT_W-1:0] heights_reg;
  reg  [         CHANNELS-1:0] hit_reg;
  reg  [         CHANNELS-1:0] active_reg;
  reg  [        PATTERN_W-1:0] pattern_reg;
  reg  [            TAG_W-1:0] tag_reg;
  reg  [                  3:0] channel;
  wire                         pipe_busy;
  wire                         handoff;

  assign s_evt_ready = init_done && (loop_state_reg == LOOP_IDLE);

  wire accept = s_evt_valid && s_evt_ready;

  // Lowest pending channel
  integer index;
  always @* begin
    channel = 4'd0;
    for (index = GAINED - 1; index >= 0; index = index - 1)
    if (pending_reg[index]) channel = index[3:0];
  end

  wire [GAINED-1:0] channel_bit = {{(GAINED - 1) {1'b0}}, 1'b1} << channel;
  wire              read_issue = (loop_state_reg == LOOP_READ);

  // Loop state
  always @* begin
    loop_state_next = loop_state_reg;
    pending_next    = pending_reg;
    case (loop_state_reg)
      LOOP_IDLE: begin
        if (accept) begin
          pending_next    = evt_hit[GAINED-1:0] & chan_active[GAINED-1:0];
          loop_state_next = (pending_next == {GAINED{1'b0}}) ? LOOP_DRAIN : LOOP_READ;
        end
      end
      LOOP_READ: begin
        pending_next = pending_reg & ~channel_bit;
        if (pending_next == {GAINED{1'b0}}) loop_state_next = LOOP_DRAIN;
      end
      LOOP_DRAIN: if (handoff) loop_state_next = LOOP_IDLE;
      default: begin
        loop_state_next = LOOP_IDLE;
        pending_next    = {GAINED{1'b0}};
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_state_reg <= LOOP_IDLE;
      pending_reg    <= {GAINED{1'b0}};
    end else begin
      loop_state_reg <= loop_state_next;
      pending_reg    <= pending_next;
    end
  end

  // Channels disabled in the accept tick leave the hit mask, and the mask itself
  // goes on with the record for the care mask of the anomaly network
  always @(posedge clk) begin
    if (accept) begin
      heights_reg <= s_evt_data[HEIGHT_LSB+:CHANNELS*HEIGHT_W];
      hit_reg     <= evt_hit & chan_active;
      active_reg  <= chan_active;
      pattern_reg <= evt_pattern;
      tag_reg     <= evt_tag;
    end
  end

  // ---- GAIN table -------------------------------------------------------------------

  wire        gain_rsp_valid;
  wire [31:0] gain_rsp_data;
  wire        gain_rsp_ue;

  localparam COUNT_W = `BRN_ERR_COUNT_W;

  wire               gain_scrub_ready;
  wire               gain_scrub_rsp_valid;
  wire               gain_scrub_corrected;
  wire               gain_scrub_ue;
  wire [COUNT_W-1:0] gain_fn_corrected;
  wire [COUNT_W-1:0] gain_fn_ue;
  wire [        1:0] gain_param_ue;
  wire               thermo_scrub_ready;
  wire               thermo_scrub_rsp_valid;
  wire               thermo_scrub_corrected;
  wire               thermo_scrub_ue;
  wire [COUNT_W-1:0] thermo_fn_corrected;
  wire [COUNT_W-1:0] thermo_fn_ue;
  wire [        1:0] thermo_param_ue;

  // Client words 0 to 31 are GAIN words {bank, c}
  /* verilator lint_off PINCONNECTEMPTY */
  brn_table_2bank #(
      .MEMS        (1),
      .MEM_W       (1),
      .DEPTH       (32),
      .ADDR_W      (5),
      .DATA_W      (32),
      .SCRUB_BASE  (0),
      .HOLE_OWNER  (0),
      .SCRUB_WORDS (160),
      .SCRUB_ADDR_W(`BRN_SCRUB_ADDR_W),
      .COUNT_W     (`BRN_ERR_COUNT_W),
      .MAX_WAIT    (`BRN_SCRUB_MAX_WAIT)
  ) u_gain (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (gain_init_done),
      .rd_en                  (read_issue),
      .rd_addr                ({tag_reg[`BRN_TAG_BANK], channel}),
      .rsp_valid              (gain_rsp_valid),
      .rsp_data               (gain_rsp_data),
      .rsp_ue                 (gain_rsp_ue),
      .wr_valid               (gain_write),
      .wr_ready               (gain_wr_ready),
      .wr_mem                 (1'b0),
      .wr_addr                ({cfg_wr_bank, cfg_wr_addr[3:0]}),
      .wr_data                (cfg_wr_data),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (gain_scrub_ready),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (gain_scrub_rsp_valid),
      .scrub_rsp_corrected    (gain_scrub_corrected),
      .scrub_rsp_uncorrectable(gain_scrub_ue),
      .fn_corrected           (gain_fn_corrected),
      .fn_uncorrectable       (gain_fn_ue),
      .ue_report              (),
      .param_ue               (gain_param_ue)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  function [COUNT_W-1:0] saturated_sum;
    input [COUNT_W-1:0] first;
    input [COUNT_W-1:0] second;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, first} + {1'b0, second};
      saturated_sum = sum[COUNT_W] ? {COUNT_W{1'b1}} : sum[COUNT_W-1:0];
    end
  endfunction

  assign s_scrub_ready           = gain_scrub_ready || thermo_scrub_ready;
  assign scrub_rsp_valid         = gain_scrub_rsp_valid || thermo_scrub_rsp_valid;
  assign scrub_rsp_corrected     = gain_scrub_corrected || thermo_scrub_corrected;
  assign scrub_rsp_uncorrectable = gain_scrub_ue || thermo_scrub_ue;
  wire [`BRN_ERR_COUNT_W-1:0] fn_corrected_next;
  wire [`BRN_ERR_COUNT_W-1:0] fn_uncorrectable_next;

  assign fn_corrected_next     = saturated_sum(gain_fn_corrected, thermo_fn_corrected);
  assign fn_uncorrectable_next = saturated_sum(gain_fn_ue, thermo_fn_ue);
  assign param_ue              = gain_param_ue | thermo_param_ue;

  // ---- Multiplier -----------------------------------------------------------------------

  reg [         3:0] issue_channel_d1_reg;
  reg [         3:0] issue_channel_d2_reg;
  reg                mul_valid_reg;
  reg [         3:0] mul_channel_reg;
  reg [HEIGHT_W-1:0] mul_height_reg;
  reg [        15:0] mul_gain_reg;
  reg [        15:0] mul_offset_reg;
  reg                product_valid_reg;
  reg [         3:0] product_channel_reg;
  // The low twelve bits are the fraction that the scaling drops
  /* verilator lint_off UNUSEDSIGNAL */
  reg [        31:0] product_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [        15:0] product_offset_reg;
  reg                scaled_valid_reg;
  reg [         3:0] scaled_channel_reg;
  reg [        15:0] scaled_reg;
  reg                gain_ue_reg;

  // Channel of each read
  always @(posedge clk) begin
    issue_channel_d1_reg <= channel;
    issue_channel_d2_reg <= issue_channel_d1_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mul_valid_reg     <= 1'b0;
      product_valid_reg <= 1'b0;
      scaled_valid_reg  <= 1'b0;
    end else begin
      mul_valid_reg     <= gain_rsp_valid;
      product_valid_reg <= mul_valid_reg;
      scaled_valid_reg  <= product_valid_reg;
    end
  end

  // Register in, multiply, register out
  always @(posedge clk) begin
    if (gain_rsp_valid) begin
      mul_channel_reg <= issue_channel_d2_reg;
      mul_height_reg  <= heights_reg[issue_channel_d2_reg*HEIGHT_W+:HEIGHT_W];
      mul_gain_reg    <= gain_rsp_data[15:0];
      mul_offset_reg  <= gain_rsp_data[31:16];
    end
  end

  always @(posedge clk) begin
    if (mul_valid_reg) begin
      product_channel_reg <= mul_channel_reg;
      product_reg         <= {16'd0, mul_height_reg} * {16'd0, mul_gain_reg};
      product_offset_reg  <= mul_offset_reg;
    end
  end

  // e = min(65535, max(0, (h GAIN >> 12) + OFFSET))
  wire [21:0] shifted = {2'b00, product_reg[31:12]} +
      {{6{product_offset_reg[15]}}, product_offset_reg};

  always @(posedge clk) begin
    if (product_valid_reg) begin
      scaled_channel_reg <= product_channel_reg;
      if (shifted[21]) scaled_reg <= 16'd0;
      else if (shifted[20:16] != 5'd0) scaled_reg <= 16'hffff;
      else scaled_reg <= shifted[15:0];
    end
  end

  // ---- Energy sums ---------------------------------------------------------------------

  reg [ENERGY_W-1:0] energy0_reg;
  reg [ENERGY_W-1:0] energy1_reg;
  reg [        15:0] energy2_reg;
  reg [        15:0] energy3_reg;

  // Six channels of 16 bits fit the 19-bit sums without saturation
  always @(posedge clk) begin
    if (accept) begin
      energy0_reg <= {ENERGY_W{1'b0}};
      energy1_reg <= {ENERGY_W{1'b0}};
      energy2_reg <= 16'd0;
      energy3_reg <= 16'd0;
    end else if (scaled_valid_reg) begin
      if (scaled_channel_reg < 4'd6) energy0_reg <= energy0_reg + {3'd0, scaled_reg};
      else if (scaled_channel_reg < 4'd12) energy1_reg <= energy1_reg + {3'd0, scaled_reg};
      else if (scaled_channel_reg == 4'd12) energy2_reg <= scaled_reg;
      else energy3_reg <= scaled_reg;
    end
  end

  // Table error of the event
  always @(posedge clk) begin
    if (accept) gain_ue_reg <= 1'b0;
    else if (gain_rsp_ue) gain_ue_reg <= 1'b1;
  end

  // ---- Log and thermometer stage ----------------------------------------------------------

  reg  [1:0] issue_channel_pending;
  wire       thermo_ready;
  wire       thermo_busy;
  wire       read_pending = read_issue || (issue_channel_pending != 2'b00);

  always @(posedge clk) begin
    if (!rst_n) issue_channel_pending <= 2'b00;
    else issue_channel_pending <= {issue_channel_pending[0], read_issue};
  end

  assign pipe_busy = read_pending || mul_valid_reg || product_valid_reg || scaled_valid_reg;
  assign handoff   = (loop_state_reg == LOOP_DRAIN) && !pipe_busy && thermo_ready;

  // Heights of the channels that left the hit mask read 0 in the raw record
  wire [CHANNELS*HEIGHT_W-1:0] member_heights;

  genvar member;
  generate
    for (member = 0; member < CHANNELS; member = member + 1) begin : g_member
      assign member_heights[member*HEIGHT_W+:HEIGHT_W] = hit_reg[member] ?
          heights_reg[member*HEIGHT_W+:HEIGHT_W] : {HEIGHT_W{1'b0}};
    end
  endgenerate

  brn_feat_thermo u_thermo (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (thermo_init_done),
      .wr_valid               (thermo_write),
      .wr_bank                (cfg_wr_bank),
      .wr_addr                (cfg_wr_addr[5:0]),
      .wr_data                ({cfg_wr_data[24:16], cfg_wr_data[8:0]}),
      .s_valid                (handoff),
      .s_ready                (thermo_ready),
      .s_energy0              (energy0_reg),
      .s_energy1              (energy1_reg),
      .s_energy2              (energy2_reg),
      .s_energy3              (energy3_reg),
      .s_hit                  (hit_reg),
      .s_active               (active_reg),
      .s_pattern              (pattern_reg),
      .s_tag                  (tag_reg),
      .s_gain_ue              (gain_ue_reg),
      .m_valid                (m_feat_valid),
      .m_ready                (m_feat_ready),
      .m_data                 (m_feat_data),
      .m_table_ue             (m_feat_table_ue),
      .busy                   (thermo_busy),
      .wr_ready               (thermo_wr_ready),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (thermo_scrub_ready),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (thermo_scrub_rsp_valid),
      .scrub_rsp_corrected    (thermo_scrub_corrected),
      .scrub_rsp_uncorrectable(thermo_scrub_ue),
      .fn_corrected           (thermo_fn_corrected),
      .fn_uncorrectable       (thermo_fn_ue),
      .param_ue               (thermo_param_ue),
      .s_heights              (member_heights)
  );

  // A scrub access keeps the clock for its response and a write-back behind it
  reg [2:0] scrub_due_reg;

  always @(posedge clk) begin
    if (!rst_n) scrub_due_reg <= 3'b000;
    else scrub_due_reg <= {scrub_due_reg[1:0], s_scrub_valid && s_scrub_ready};
  end

  assign busy = !init_done || (loop_state_reg != LOOP_IDLE) || pipe_busy || thermo_busy ||
      (|scrub_due_reg);

  // ---- Functional error report -------------------------------------------------

  // The flags leave a register so that no unit input reaches them in the same tick
  brn_err_report u_err_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .we                (1'b1),
      .corrected_next    (fn_corrected_next),
      .uncorrectable_next(fn_uncorrectable_next),
      .corrected         (fn_corrected),
      .uncorrectable     (fn_uncorrectable)
  );

endmodule
