// ============================================================================
// brn_shaper_residue.v : modulo-3 check of the pole-zero product
// ============================================================================

module brn_shaper_residue #(
    parameter PZ_W = 24,
    parameter E_W  = 17,
    parameter ME_W = 42
) (
    input  wire [PZ_W-1:0] pz,
    input  wire [ E_W-1:0] e,
    input  wire [ME_W-1:0] product,
    output wire [     1:0] expected,
    output wire [     1:0] actual
);

  // Because 4 is 1 modulo 3, a word's residue is that of the sum of its base-4 digits,
  // and every single bit flip changes it
  function [1:0] mod3_add;
    input [1:0] a;
    input [1:0] b;
    reg [2:0] sum;
    begin
      sum      = {1'b0, a} + {1'b0, b};
      mod3_add = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  function [1:0] residue3;
    input [47:0] value;
    reg [1:0] level[0:23];
    integer digit;
    begin
      for (digit = 0; digit < 24; digit = digit + 1)
      level[digit] = (value[2*digit+:2] == 2'd3) ? 2'd0 : value[2*digit+:2];
      for (digit = 0; digit < 12; digit = digit + 1)
      level[digit] = mod3_add(level[2*digit], level[2*digit+1]);
      for (digit = 0; digit < 6; digit = digit + 1)
      level[digit] = mod3_add(level[2*digit], level[2*digit+1]);
      for (digit = 0; digit < 3; digit = digit + 1)
      level[digit] = mod3_add(level[2*digit], level[2*digit+1]);
      residue3 = mod3_add(mod3_add(level[0], level[1]), level[2]);
    end
  endfunction

  // e = E - 2^17 s for the bit pattern E, and 2^17 is 2 modulo 3. The product word is the
  // product plus 2^42 when it is negative, and 2^42 is 1 modulo 3.
  wire e_negative = e[E_W-1];
  wire [1:0] pz_residue = residue3({{(48 - PZ_W) {1'b0}}, pz});
  wire [1:0] e_residue = mod3_add(residue3({{(48 - E_W) {1'b0}}, e}), {1'b0, e_negative});
  wire [1:0] product_residue_raw = ((pz_residue == 2'd0) || (e_residue == 2'd0)) ? 2'd0 :
      (pz_residue == e_residue) ? 2'd1 : 2'd2;
  wire product_negative = e_negative && (pz != {PZ_W{1'b0}});

  assign expected = mod3_add(product_residue_raw, {1'b0, product_negative});
  assign actual   = residue3({{(48 - ME_W) {1'b0}}, product});

endmodule
