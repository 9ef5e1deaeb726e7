// ============================================================================
// brn_secded_enc.v : extended Hamming SECDED encoder
// ============================================================================

// Non-ANSI header because the code width is derived from DATA_W
module brn_secded_enc (
    data,
    code
);

  parameter DATA_W = 64;

  // ---- Code geometry -------------------------------------------------------

  `include "brn_secded.vh"

  localparam CHECK_W = check_bits(DATA_W);
  localparam CODE_W = DATA_W + CHECK_W + 1;

  input wire [DATA_W-1:0] data;
  output wire [CODE_W-1:0] code;

  // ---- Check bits ----------------------------------------------------------

  wire [CHECK_W-1:0] check;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = check_mask(bit_index);
      assign check[bit_index] = ^(data & MASK);
    end
  endgenerate

  // ---- Codeword ------------------------------------------------------------

  wire overall_parity = ^{check, data};

  assign code = {overall_parity, check, data};

endmodule
