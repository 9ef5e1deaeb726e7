// ============================================================================
// brn_secded_dec.v : extended Hamming SECDED decoder
// ============================================================================

// Non-ANSI header because the code width is derived from DATA_W
module brn_secded_dec (
    code,
    data,
    corrected,
    uncorrectable
);

  parameter DATA_W = 64;

  // ---- Code geometry -------------------------------------------------------

  `include "brn_secded.vh"

  localparam CHECK_W = check_bits(DATA_W);
  localparam CODE_W = DATA_W + CHECK_W + 1;
  localparam integer LAST_POSITION = DATA_W + CHECK_W;
  localparam [CHECK_W-1:0] LAST_SYNDROME = LAST_POSITION[CHECK_W-1:0];

  input wire [CODE_W-1:0] code;
  output wire [DATA_W-1:0] data;
  output wire corrected;
  output wire uncorrectable;

  // ---- Codeword fields -----------------------------------------------------

  wire [ DATA_W-1:0] data_in = code[DATA_W-1:0];
  wire [CHECK_W-1:0] check_in = code[DATA_W+CHECK_W-1:DATA_W];

  // ---- Syndrome ------------------------------------------------------------

  wire [CHECK_W-1:0] syndrome;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin : g_syndrome
      localparam [DATA_W-1:0] MASK = check_mask(bit_index);
      assign syndrome[bit_index] = check_in[bit_index] ^ (^(data_in & MASK));
    end
  endgenerate

  // Odd parity over the whole word means an odd number of flipped bits
  wire parity_error = ^code;
  wire syndrome_zero = (syndrome == {CHECK_W{1'b0}});
  wire syndrome_in_range = (syndrome <= LAST_SYNDROME);

  // ---- Correction ----------------------------------------------------------

  genvar index;
  generate
    for (index = 0; index < DATA_W; index = index + 1) begin : g_correct
      localparam integer POSITION = data_position(index);
      localparam [CHECK_W-1:0] MATCH = POSITION[CHECK_W-1:0];
      assign data[index] = data_in[index] ^ (parity_error && (syndrome == MATCH));
    end
  endgenerate

  // ---- Status --------------------------------------------------------------

  assign corrected = parity_error && syndrome_in_range;
  assign uncorrectable = (!parity_error && !syndrome_zero) || (parity_error && !syndrome_in_range);

endmodule
