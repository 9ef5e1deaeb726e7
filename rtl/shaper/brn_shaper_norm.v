// ============================================================================
// brn_shaper_norm.v : peak normalization, round, shift and saturate
// ============================================================================

module brn_shaper_norm #(
    parameter SIDE_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire              in_scale,
    input  wire [      46:0] in_peak,
    input  wire [      15:0] in_gain,
    input  wire [       5:0] in_shift,
    input  wire [SIDE_W-1:0] in_side,
    output wire              out_valid,
    output wire [      15:0] out_height,
    output wire [SIDE_W-1:0] out_side
);

  localparam PART_W = 32;
  localparam SUM_W = 64;

  // ---- Partial products ------------------------------------------------------------

  // The 47-bit peak is cut into three 16-bit pieces, one 16x16 product each
  reg               n1_valid_reg;
  reg               n1_scale_reg;
  reg  [PART_W-1:0] n1_low_reg;
  reg  [PART_W-1:0] n1_mid_reg;
  reg  [PART_W-1:0] n1_high_reg;
  reg  [       5:0] n1_shift_reg;
  reg  [ SUM_W-1:0] n1_round_reg;
  reg  [SIDE_W-1:0] n1_side_reg;

  wire [      15:0] peak_low = in_peak[15:0];
  wire [      15:0] peak_mid = in_peak[31:16];
  wire [      15:0] peak_high = {1'b0, in_peak[46:32]};

  always @(posedge clk) begin
    if (!rst_n) n1_valid_reg <= 1'b0;
    else n1_valid_reg <= in_valid;
  end

  // Rounding term, decoded here to keep it off the sum stage
  wire [SUM_W-1:0] round_term = (in_shift == 6'd0) ? {SUM_W{1'b0}} :
      ({{(SUM_W - 1) {1'b0}}, 1'b1} << (in_shift - 6'd1));

  always @(posedge clk) begin
    n1_scale_reg <= in_scale;
    n1_low_reg   <= peak_low * in_gain;
    n1_mid_reg   <= peak_mid * in_gain;
    n1_high_reg  <= peak_high * in_gain;
    n1_shift_reg <= in_shift;
    n1_round_reg <= round_term;
    n1_side_reg  <= in_side;
  end

  // ---- Sum with the rounding term ----------------------------------------------------

  wire [SUM_W-1:0] product = {32'd0, n1_low_reg} + {16'd0, n1_mid_reg, 16'd0} +
      {n1_high_reg, 32'd0} + n1_round_reg;

  reg n2_valid_reg;
  reg n2_scale_reg;
  reg [SUM_W-1:0] n2_sum_reg;
  reg [5:0] n2_shift_reg;
  reg [SIDE_W-1:0] n2_side_reg;

  always @(posedge clk) begin
    if (!rst_n) n2_valid_reg <= 1'b0;
    else n2_valid_reg <= n1_valid_reg;
  end

  always @(posedge clk) begin
    n2_scale_reg <= n1_scale_reg;
    n2_sum_reg   <= product;
    n2_shift_reg <= n1_shift_reg;
    n2_side_reg  <= n1_side_reg;
  end

  // ---- Shift and saturate --------------------------------------------------------------

  wire [ SUM_W-1:0] shifted = n2_sum_reg >> n2_shift_reg;
  wire              overflow = |shifted[SUM_W-1:16];
  wire [      15:0] height = !n2_scale_reg ? 16'd0 : overflow ? 16'hFFFF : shifted[15:0];

  reg               n3_valid_reg;
  reg  [      15:0] n3_height_reg;
  reg  [SIDE_W-1:0] n3_side_reg;

  always @(posedge clk) begin
    if (!rst_n) n3_valid_reg <= 1'b0;
    else n3_valid_reg <= n2_valid_reg;
  end

  always @(posedge clk) begin
    n3_height_reg <= height;
    n3_side_reg   <= n2_side_reg;
  end

  assign out_valid  = n3_valid_reg;
  assign out_height = n3_height_reg;
  assign out_side   = n3_side_reg;

endmodule
