// ============================================================================
// brn_shaper_filter.v : time-shared recursive trapezoid of one lane
// ============================================================================

module brn_shaper_filter #(
    parameter SIDE_W = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    output wire                     init_done,
    // Sample and settings, one a tick
    input  wire                     in_valid,
    input  wire                     in_run,
    input  wire        [       1:0] in_slot,
    input  wire signed [      14:0] in_value,
    input  wire        [       6:0] in_rise,
    input  wire        [       6:0] in_span,
    input  wire        [      23:0] in_pz,
    input  wire                     in_restart,
    input  wire        [SIDE_W-1:0] in_side,
    // Filter output, eight ticks later
    output wire                     out_valid,
    output wire                     out_run,
    output wire        [       1:0] out_slot,
    output wire signed [      47:0] out_q,
    output wire                     out_restart,
    output wire                     out_settle,
    output wire        [SIDE_W-1:0] out_side,
    // Channels whose filter stages held an upset, one tick after it was seen
    output wire        [       3:0] out_upset
);

  localparam CHANNELS = 4;
  localparam V_W = 15;
  localparam U_W = 16;
  localparam E_W = 17;
  localparam P_W = 22;
  localparam PZ_W = 24;
  localparam ME_W = 42;
  localparam R_W = 42;
  localparam Q_W = 48;
  localparam COUNT_W = 7;
  localparam AGE_W = 8;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam V_ADDR_W = 8;
  localparam U_ADDR_W = 9;

  // ---- Pipeline registers ------------------------------------------------------

  // Stage names give the tick after the sample arrived at the lane
  reg               s4_valid_reg;
  reg               s5_valid_reg;
  reg               s6_valid_reg;
  reg               s7_valid_reg;
  reg               s8_valid_reg;
  reg               s9_valid_reg;
  reg               s10_valid_reg;
  reg               s11_valid_reg;
  reg               s4_run_reg;
  reg               s5_run_reg;
  reg               s6_run_reg;
  reg               s7_run_reg;
  reg               s8_run_reg;
  reg               s9_run_reg;
  reg               s10_run_reg;
  reg               s11_run_reg;
  reg [        1:0] s4_slot_reg;
  reg [        1:0] s5_slot_reg;
  reg [        1:0] s6_slot_reg;
  reg [        1:0] s7_slot_reg;
  reg [        1:0] s8_slot_reg;
  reg [        1:0] s9_slot_reg;
  reg [        1:0] s10_slot_reg;
  reg [        1:0] s11_slot_reg;
  reg [ SIDE_W-1:0] s4_side_reg;
  reg [ SIDE_W-1:0] s5_side_reg;
  reg [ SIDE_W-1:0] s6_side_reg;
  reg [ SIDE_W-1:0] s7_side_reg;
  reg [ SIDE_W-1:0] s8_side_reg;
  reg [ SIDE_W-1:0] s9_side_reg;
  reg [ SIDE_W-1:0] s10_side_reg;
  reg [ SIDE_W-1:0] s11_side_reg;
  reg [COUNT_W-1:0] s4_count_reg;
  reg [COUNT_W-1:0] s5_count_reg;
  reg [COUNT_W-1:0] s6_count_reg;
  reg [COUNT_W-1:0] s7_count_reg;
  reg [COUNT_W-1:0] s8_count_reg;
  reg [    V_W-1:0] s4_value_reg;
  reg [    V_W-1:0] s5_value_reg;
  reg [    V_W-1:0] s6_value_reg;
  reg [    V_W-1:0] s7_value_reg;
  reg [        6:0] s4_rise_reg;
  reg [        6:0] s5_rise_reg;
  reg [        6:0] s6_rise_reg;
  reg [        6:0] s4_span_reg;
  reg [        6:0] s5_span_reg;
  reg [        6:0] s6_span_reg;
  reg [   PZ_W-1:0] s4_pz_reg;
  reg [   PZ_W-1:0] s5_pz_reg;
  reg [   PZ_W-1:0] s6_pz_reg;
  reg [   PZ_W-1:0] s7_pz_reg;
  reg [   PZ_W-1:0] s8_pz_reg;
  reg               s4_restart_reg;
  reg               s5_restart_reg;
  reg               s6_restart_reg;
  reg               s7_restart_reg;
  reg               s8_restart_reg;
  reg               s9_restart_reg;
  reg               s10_restart_reg;
  reg               s11_restart_reg;
  reg               s7_settle_reg;
  reg               s8_settle_reg;
  reg               s9_settle_reg;
  reg               s10_settle_reg;
  reg               s11_settle_reg;

  // ---- Control pipeline --------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg  <= 1'b0;
      s5_valid_reg  <= 1'b0;
      s6_valid_reg  <= 1'b0;
      s7_valid_reg  <= 1'b0;
      s8_valid_reg  <= 1'b0;
      s9_valid_reg  <= 1'b0;
      s10_valid_reg <= 1'b0;
      s11_valid_reg <= 1'b0;
      s4_run_reg    <= 1'b0;
      s5_run_reg    <= 1'b0;
      s6_run_reg    <= 1'b0;
      s7_run_reg    <= 1'b0;
      s8_run_reg    <= 1'b0;
      s9_run_reg    <= 1'b0;
      s10_run_reg   <= 1'b0;
      s11_run_reg   <= 1'b0;
    end else begin
      s4_valid_reg  <= in_valid;
      s5_valid_reg  <= s4_valid_reg;
      s6_valid_reg  <= s5_valid_reg;
      s7_valid_reg  <= s6_valid_reg;
      s8_valid_reg  <= s7_valid_reg;
      s9_valid_reg  <= s8_valid_reg;
      s10_valid_reg <= s9_valid_reg;
      s11_valid_reg <= s10_valid_reg;
      s4_run_reg    <= in_valid && in_run;
      s5_run_reg    <= s4_run_reg;
      s6_run_reg    <= s5_run_reg;
      s7_run_reg    <= s6_run_reg;
      s8_run_reg    <= s7_run_reg;
      s9_run_reg    <= s8_run_reg;
      s10_run_reg   <= s9_run_reg;
      s11_run_reg   <= s10_run_reg;
    end
  end

  always @(posedge clk) begin
    s4_slot_reg     <= in_slot;
    s5_slot_reg     <= s4_slot_reg;
    s6_slot_reg     <= s5_slot_reg;
    s7_slot_reg     <= s6_slot_reg;
    s8_slot_reg     <= s7_slot_reg;
    s9_slot_reg     <= s8_slot_reg;
    s10_slot_reg    <= s9_slot_reg;
    s11_slot_reg    <= s10_slot_reg;
    s4_side_reg     <= in_side;
    s5_side_reg     <= s4_side_reg;
    s6_side_reg     <= s5_side_reg;
    s7_side_reg     <= s6_side_reg;
    s8_side_reg     <= s7_side_reg;
    s9_side_reg     <= s8_side_reg;
    s10_side_reg    <= s9_side_reg;
    s11_side_reg    <= s10_side_reg;
    s4_value_reg    <= in_value;
    s5_value_reg    <= s4_value_reg;
    s6_value_reg    <= s5_value_reg;
    s7_value_reg    <= s6_value_reg;
    s4_rise_reg     <= in_rise;
    s5_rise_reg     <= s4_rise_reg;
    s6_rise_reg     <= s5_rise_reg;
    s4_span_reg     <= in_span;
    s5_span_reg     <= s4_span_reg;
    s6_span_reg     <= s5_span_reg;
    s4_pz_reg       <= in_pz;
    s5_pz_reg       <= s4_pz_reg;
    s6_pz_reg       <= s5_pz_reg;
    s7_pz_reg       <= s6_pz_reg;
    s8_pz_reg       <= s7_pz_reg;
    s4_restart_reg  <= in_restart;
    s5_restart_reg  <= s4_restart_reg;
    s6_restart_reg  <= s5_restart_reg;
    s8_restart_reg  <= s7_restart_reg;
    s9_restart_reg  <= s8_restart_reg;
    s10_restart_reg <= s9_restart_reg;
    s11_restart_reg <= s10_restart_reg;
    s8_settle_reg   <= s7_settle_reg;
    s9_settle_reg   <= s8_settle_reg;
    s10_settle_reg  <= s9_settle_reg;
    s11_settle_reg  <= s10_settle_reg;
    s5_count_reg    <= s4_count_reg;
    s6_count_reg    <= s5_count_reg;
    s7_count_reg    <= s6_count_reg;
    s8_count_reg    <= s7_count_reg;
  end

  // ---- Running state access -------------------------------------------------------

  // A channel's age, p and q are read one tick before they are updated. When the same
  // channel sits in the update stage at that moment, its new value is forwarded
  // instead of the stored one, because the store is written only at the end of the tick.
  reg  [CHANNELS-1:0] s7_write_reg;
  reg  [CHANNELS-1:0] s10_write_reg;
  reg                 s6_forward_reg;
  reg                 s9_forward_reg;

  wire [CHANNELS-1:0] s7_write_now = {{(CHANNELS - 1) {1'b0}}, s6_run_reg} << s6_slot_reg;
  wire [CHANNELS-1:0] s10_write_now = {{(CHANNELS - 1) {1'b0}}, s9_run_reg} << s9_slot_reg;
  wire                s6_forward_now = s6_run_reg && (s6_slot_reg == s5_slot_reg);
  wire                s9_forward_now = s9_run_reg && (s9_slot_reg == s8_slot_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      s7_write_reg   <= {CHANNELS{1'b0}};
      s10_write_reg  <= {CHANNELS{1'b0}};
      s6_forward_reg <= 1'b0;
      s9_forward_reg <= 1'b0;
    end else begin
      s7_write_reg   <= s7_write_now;
      s10_write_reg  <= s10_write_now;
      s6_forward_reg <= s6_forward_now;
      s9_forward_reg <= s9_forward_now;
    end
  end

  // ---- Sample counters (entry stage) -------------------------------------------

  // The sample count addresses both delay lines. It is triplicated because a flipped
  // count would misalign the taps and offset the sums for good.
  wire [COUNT_W-1:0] count_vote                      [0:CHANNELS-1];
  wire [COUNT_W-1:0] count = count_vote[in_slot];
  wire               count_step = in_valid && in_run;

  // ---- Running state (p stage and q stage) --------------------------------------

  wire [  AGE_W-1:0] age_vote                        [0:CHANNELS-1];
  wire [    P_W-1:0] p_vote                          [0:CHANNELS-1];
  wire [    Q_W-1:0] q_vote                          [0:CHANNELS-1];
  wire [  AGE_W-1:0] age_new;
  wire [    P_W-1:0] p_new;
  wire [    Q_W-1:0] q_new;

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      localparam [1:0] CHANNEL_ID = channel;

      /* verilator lint_off UNUSEDSIGNAL */
      // Copy mismatches repair themselves in the next tick and are not reported
      wire count_mismatch;
      wire age_mismatch;
      wire p_mismatch;
      wire q_mismatch;
      /* verilator lint_on UNUSEDSIGNAL */

      brn_tmr_reg #(
          .WIDTH      (COUNT_W),
          .RESET_VALUE(0)
      ) u_count (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (count_step && (in_slot == CHANNEL_ID)),
          .wdata   (count + 1'b1),
          .q       (count_vote[channel]),
          .mismatch(count_mismatch)
      );

      brn_tmr_reg #(
          .WIDTH      (AGE_W),
          .RESET_VALUE(0)
      ) u_age (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (s7_write_reg[channel]),
          .wdata   (age_new),
          .q       (age_vote[channel]),
          .mismatch(age_mismatch)
      );

      brn_tmr_reg #(
          .WIDTH      (P_W),
          .RESET_VALUE(0)
      ) u_p (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (s7_write_reg[channel]),
          .wdata   (p_new),
          .q       (p_vote[channel]),
          .mismatch(p_mismatch)
      );

      brn_tmr_reg #(
          .WIDTH      (Q_W),
          .RESET_VALUE(0)
      ) u_q (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (s10_write_reg[channel]),
          .wdata   (q_new),
          .q       (q_vote[channel]),
          .mismatch(q_mismatch)
      );
    end
  endgenerate

  always @(posedge clk) begin
    s4_count_reg <= count;
  end

  // ---- Delay lines ---------------------------------------------------------------

  // v waits k samples in the first line and u = v[n] - v[n-k] waits l samples in the
  // second, so e[n] = u[n] - u[n-l] needs two reads a tick instead of three
  wire [V_ADDR_W-1:0] v_rd_addr = {in_slot, count[5:0] - in_rise[5:0]};
  wire [U_ADDR_W-1:0] u_rd_addr = {in_slot, count - in_span};
  wire [V_ADDR_W-1:0] v_wr_addr = {s4_slot_reg, s4_count_reg[5:0]};
  wire [U_ADDR_W-1:0] u_wr_addr = {s8_slot_reg, s8_count_reg};
  wire                delay_read = in_valid && in_run;
  wire [     V_W-1:0] v_tap;
  wire [     U_W-1:0] u_tap;
  wire                v_tap_ue;
  wire                u_tap_ue;
  reg  [     U_W-1:0] s8_u_reg;

  brn_shaper_delay #(
      .V_W     (V_W),
      .U_W     (U_W),
      .V_ADDR_W(V_ADDR_W),
      .U_ADDR_W(U_ADDR_W)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .rd_en    (delay_read),
      .v_rd_addr(v_rd_addr),
      .u_rd_addr(u_rd_addr),
      .v_tap    (v_tap),
      .v_tap_ue (v_tap_ue),
      .u_tap    (u_tap),
      .u_tap_ue (u_tap_ue),
      .v_wr_en  (s4_run_reg),
      .v_wr_addr(v_wr_addr),
      .v_wr_data(s4_value_reg),
      .u_wr_en  (s8_run_reg),
      .u_wr_addr(u_wr_addr),
      .u_wr_data(s8_u_reg)
  );

  // ---- Taps (s5 to s6) -----------------------------------------------------------

  reg [V_W-1:0] s6_v_tap_reg;
  reg [U_W-1:0] s6_u_tap_reg;
  reg           s6_v_ue_reg;
  reg           s6_u_ue_reg;

  always @(posedge clk) begin
    s6_v_tap_reg <= v_tap;
    s6_u_tap_reg <= u_tap;
    s6_v_ue_reg  <= v_tap_ue;
    s6_u_ue_reg  <= u_tap_ue;
  end

  // ---- Differences (s6 to s7) -------------------------------------------------------

  wire signed [U_W-1:0] diff_k = $signed(
      {s6_value_reg[V_W-1], s6_value_reg}
  ) - $signed(
      {s6_v_tap_reg[V_W-1], s6_v_tap_reg}
  );
  wire signed [E_W-1:0] diff_kl = $signed(
      {diff_k[U_W-1], diff_k}
  ) - $signed(
      {s6_u_tap_reg[U_W-1], s6_u_tap_reg}
  );

  reg [U_W-1:0] s7_diff_k_reg;
  reg [E_W-1:0] s7_diff_kl_reg;

  always @(posedge clk) begin
    s7_diff_k_reg  <= diff_k;
    s7_diff_kl_reg <= diff_kl;
  end

  // ---- Restart decision and state read (s6 to s7) -------------------------------------

  // Taps that reach back before the filter start count as zero. A bad word read through
  // a live tap restarts the channel with this sample as its first.
  wire [AGE_W-1:0] age = s6_forward_reg ? age_new : age_vote[s6_slot_reg];
  wire [  P_W-1:0] p_old = s6_forward_reg ? p_new : p_vote[s6_slot_reg];
  wire             k_live = (age >= {1'b0, s6_rise_reg});
  wire             l_live = (age >= {1'b0, s6_span_reg});
  wire             ue_hit = (k_live && s6_v_ue_reg) || (l_live && s6_u_ue_reg);
  wire             restart = s6_restart_reg || ue_hit;
  wire [AGE_W-1:0] age_now = restart ? {AGE_W{1'b0}} : age;
  wire [AGE_W-1:0] settle_len = {1'b0, s6_rise_reg} + {1'b0, s6_span_reg};

  reg              s7_tap_k_reg;
  reg              s7_tap_l_reg;
  reg  [AGE_W-1:0] s7_age_reg;
  reg  [  P_W-1:0] s7_p_base_reg;

  wire             tap_k_now = k_live && !restart;
  wire             tap_l_now = l_live && !restart;
  wire [  P_W-1:0] p_base_now = restart ? {P_W{1'b0}} : p_old;

  always @(posedge clk) begin
    s7_restart_reg <= restart;
    s7_tap_k_reg   <= tap_k_now;
    s7_tap_l_reg   <= tap_l_now;
    s7_age_reg     <= age_now;
    s7_settle_reg  <= (age_now < settle_len);
    s7_p_base_reg  <= p_base_now;
  end

  // ---- Masking and p (s7 to s8) -----------------------------------------------------

  wire signed [U_W-1:0] value_u = {s7_value_reg[V_W-1], s7_value_reg};
  wire signed [U_W-1:0] u_now = s7_tap_k_reg ? s7_diff_k_reg : value_u;
  wire signed [E_W-1:0] e_now = s7_tap_l_reg ? s7_diff_kl_reg : {u_now[U_W-1], u_now};

  assign p_new   = s7_p_base_reg + {{(P_W - E_W) {e_now[E_W-1]}}, e_now};
  assign age_new = (s7_age_reg == AGE_MAX) ? AGE_MAX : s7_age_reg + 1'b1;

  reg [E_W-1:0] s8_e_reg;
  reg [P_W-1:0] s8_p_reg;

  always @(posedge clk) begin
    s8_u_reg <= u_now;
    s8_e_reg <= e_now;
    s8_p_reg <= p_new;
  end

  // ---- Pole-zero product (s8 to s9) ------------------------------------------------

  wire signed [PZ_W:0] pz_signed = {1'b0, s8_pz_reg};
  wire signed [E_W-1:0] e_signed = s8_e_reg;
  wire signed [ME_W-1:0] pz_product = pz_signed * e_signed;

  reg [ME_W-1:0] s9_product_reg;
  reg [P_W-1:0] s9_p_reg;

  always @(posedge clk) begin
    s9_product_reg <= pz_product;
    s9_p_reg       <= s8_p_reg;
  end

  // ---- r = 256 p + M e (s9 to s10) ---------------------------------------------------

  wire signed [R_W-1:0] p_scaled = {{(R_W - P_W - 8) {s9_p_reg[P_W-1]}}, s9_p_reg, 8'd0};
  wire signed [R_W-1:0] r_now = p_scaled + s9_product_reg;

  wire [Q_W-1:0] q_old = s9_forward_reg ? q_new : q_vote[s9_slot_reg];
  wire [Q_W-1:0] q_base_now = s9_restart_reg ? {Q_W{1'b0}} : q_old;

  reg [R_W-1:0] s10_r_reg;
  reg [Q_W-1:0] s10_q_base_reg;

  always @(posedge clk) begin
    s10_r_reg      <= r_now;
    s10_q_base_reg <= q_base_now;
  end

  // ---- q (s10 to s11) -----------------------------------------------------------------

  assign q_new = s10_q_base_reg + {{(Q_W - R_W) {s10_r_reg[R_W-1]}}, s10_r_reg};

  reg [Q_W-1:0] s11_q_reg;

  always @(posedge clk) begin
    s11_q_reg <= q_new;
  end

  // ---- Product residue -------------------------------------------------------------------

  // The product register is checked by its residue modulo 3 instead of a shadow, so the
  // multiplier output drives no extra load on the longest path of the lane
  wire [1:0] product_residue_now;
  wire [1:0] product_residue;

  brn_shaper_residue #(
      .PZ_W(PZ_W),
      .E_W (E_W),
      .ME_W(ME_W)
  ) u_residue (
      .pz      (s8_pz_reg),
      .e       (s8_e_reg),
      .product (s9_product_reg),
      .expected(product_residue_now),
      .actual  (product_residue)
  );

  // ---- Upset detection -----------------------------------------------------------------

  // Every stage register from tick a+4 to a+10 that reaches the running sums or the delay
  // lines is compared with a shadow. A data mismatch in a stage that holds a filtered
  // sample flags that sample's channel. A mismatch in the fields that choose the channel
  // flags all four, because the update may have reached any of them.
  localparam SETTINGS_W = 7 + 7 + PZ_W;
  localparam S4_DATA_W = V_W + COUNT_W + SETTINGS_W + 1;
  localparam S6_DATA_W = S4_DATA_W + V_W + U_W + 2;
  localparam S7_DATA_W = V_W + COUNT_W + PZ_W + 1 + U_W + E_W + 2 + AGE_W + P_W;
  localparam S8_DATA_W = COUNT_W + PZ_W + 1 + U_W + E_W + P_W;
  localparam S9_DATA_W = 1 + 2 + P_W;
  localparam S10_DATA_W = R_W + Q_W;

  wire [S4_DATA_W-1:0] s4_data_now = {in_value, count, in_rise, in_span, in_pz, in_restart};
  wire [S4_DATA_W-1:0] s4_data = {
    s4_value_reg, s4_count_reg, s4_rise_reg, s4_span_reg, s4_pz_reg, s4_restart_reg
  };
  wire [S4_DATA_W-1:0] s5_data = {
    s5_value_reg, s5_count_reg, s5_rise_reg, s5_span_reg, s5_pz_reg, s5_restart_reg
  };
  wire [S6_DATA_W-1:0] s6_data_now = {s5_data, v_tap, u_tap, v_tap_ue, u_tap_ue};
  wire [S6_DATA_W-1:0] s6_data = {
    s6_value_reg,
    s6_count_reg,
    s6_rise_reg,
    s6_span_reg,
    s6_pz_reg,
    s6_restart_reg,
    s6_v_tap_reg,
    s6_u_tap_reg,
    s6_v_ue_reg,
    s6_u_ue_reg
  };
  wire [S7_DATA_W-1:0] s7_data_now = {
    s6_value_reg,
    s6_count_reg,
    s6_pz_reg,
    restart,
    diff_k,
    diff_kl,
    tap_k_now,
    tap_l_now,
    age_now,
    p_base_now
  };
  wire [S7_DATA_W-1:0] s7_data = {
    s7_value_reg,
    s7_count_reg,
    s7_pz_reg,
    s7_restart_reg,
    s7_diff_k_reg,
    s7_diff_kl_reg,
    s7_tap_k_reg,
    s7_tap_l_reg,
    s7_age_reg,
    s7_p_base_reg
  };
  wire [S8_DATA_W-1:0] s8_data_now = {s7_count_reg, s7_pz_reg, s7_restart_reg, u_now, e_now, p_new};
  wire [S8_DATA_W-1:0] s8_data = {
    s8_count_reg, s8_pz_reg, s8_restart_reg, s8_u_reg, s8_e_reg, s8_p_reg
  };
  wire [S9_DATA_W-1:0] s9_data_now = {s8_restart_reg, product_residue_now, s8_p_reg};
  wire [S9_DATA_W-1:0] s9_data = {s9_restart_reg, product_residue, s9_p_reg};
  wire [S10_DATA_W-1:0] s10_data_now = {r_now, q_base_now};
  wire [S10_DATA_W-1:0] s10_data = {s10_r_reg, s10_q_base_reg};

  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only, which excuses a running state read after an upset
  wire upset_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_shaper_shadow #(
      .S4_DATA_W (S4_DATA_W),
      .S6_DATA_W (S6_DATA_W),
      .S7_DATA_W (S7_DATA_W),
      .S8_DATA_W (S8_DATA_W),
      .S9_DATA_W (S9_DATA_W),
      .S10_DATA_W(S10_DATA_W)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .s4_data_next(s4_data_now),
      .s4_data(s4_data),
      .s5_data(s5_data),
      .s6_data_next(s6_data_now),
      .s6_data(s6_data),
      .s7_data_next(s7_data_now),
      .s7_data(s7_data),
      .s8_data_next(s8_data_now),
      .s8_data(s8_data),
      .s9_data_next(s9_data_now),
      .s9_data(s9_data),
      .s10_data_next(s10_data_now),
      .s10_data(s10_data),
      .run_next({s8_run_reg, s7_run_reg, s6_run_reg, s5_run_reg, s4_run_reg, count_step}),
      .run({s9_run_reg, s8_run_reg, s7_run_reg, s6_run_reg, s5_run_reg, s4_run_reg}),
      .slot_next({s8_slot_reg, s7_slot_reg, s6_slot_reg, s5_slot_reg, s4_slot_reg, in_slot}),
      .slot({s9_slot_reg, s8_slot_reg, s7_slot_reg, s6_slot_reg, s5_slot_reg, s4_slot_reg}),
      .write_next({s10_write_now, s7_write_now}),
      .write({s10_write_reg, s7_write_reg}),
      .forward_next({s9_forward_now, s6_forward_now}),
      .forward({s9_forward_reg, s6_forward_reg}),
      .upset_channels(out_upset),
      .upset_seen(upset_seen)
  );

  // ---- Outputs --------------------------------------------------------------------------

  assign out_valid   = s11_valid_reg;
  assign out_run     = s11_run_reg;
  assign out_slot    = s11_slot_reg;
  assign out_q       = s11_q_reg;
  assign out_restart = s11_restart_reg;
  assign out_settle  = s11_settle_reg;
  assign out_side    = s11_side_reg;

endmodule
