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

  function integer check_bits;
    input integer width;
    integer bits;
    begin
      bits = 1;
      while ((1 << bits) < width + bits + 1) bits = bits + 1;
      check_bits = bits;
    end
  endfunction

  // Hamming position of data bit `index`, skipping the powers of two
  function integer data_position;
    input integer index;
    integer position;
    integer count;
    begin
      count         = 0;
      data_position = 0;
      for (position = 3; count <= index; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == index) data_position = position;
          count = count + 1;
        end
      end
    end
  endfunction

  function [DATA_W-1:0] check_mask;
    input integer bit_index;
    integer index;
    begin
      for (index = 0; index < DATA_W; index = index + 1)
      check_mask[index] = ((data_position(index) >> bit_index) & 1) != 0;
    end
  endfunction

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
