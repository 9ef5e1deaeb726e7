// ============================================================================
// brn_crc32.v : parallel CRC-32 update, zlib convention
// ============================================================================

module brn_crc32 #(
    parameter DATA_W = 32
) (
    input  wire [      31:0] crc_in,
    input  wire [DATA_W-1:0] data,
    output wire [      31:0] crc_out
);

  localparam [31:0] POLYNOMIAL = 32'hEDB88320;

  reg     [31:0] crc_next;
  integer        index;

  // Reflected shift register unrolled over the word, bit 0 first
  always @* begin
    crc_next = crc_in;
    for (index = 0; index < DATA_W; index = index + 1) begin
      if (crc_next[0] ^ data[index]) crc_next = (crc_next >> 1) ^ POLYNOMIAL;
      else crc_next = crc_next >> 1;
    end
  end

  assign crc_out = crc_next;

endmodule
