// ============================================================================
// brn_tlm_hk.v : housekeeping request, skip count and snapshot
// ============================================================================

`include "brn_defs.vh"

module brn_tlm_hk (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      hk_due,
    input  wire [`BRN_HK_DATA_W-1:0] hk_data,
    input  wire                      start,
    input  wire                      advance,
    output wire                      pending,
    output wire [              31:0] word,
    output wire                      hk_snapshot_pulse,
    output wire                      hk_skip_pulse
);

  // ---- Request -----------------------------------------------------------------

  reg pending_reg;
  reg snapshot_pulse_reg;
  reg skip_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg        <= 1'b0;
      snapshot_pulse_reg <= 1'b0;
      skip_pulse_reg     <= 1'b0;
    end else begin
      pending_reg        <= hk_due || (pending_reg && !start);
      snapshot_pulse_reg <= start;
      skip_pulse_reg     <= hk_due && pending_reg && !start;
    end
  end

  assign pending           = pending_reg;
  assign hk_snapshot_pulse = snapshot_pulse_reg;
  assign hk_skip_pulse     = skip_pulse_reg;

  // ---- Snapshot ------------------------------------------------------------------

  // Each word is held with its own SECDED check bits, and the words move down one
  // place at every word of the packet, so the word sent is always at the front
  localparam WORDS = `BRN_HK_DATA_W / 32;
  localparam CODE_W = 39;
  localparam SNAPSHOT_W = WORDS * CODE_W;

  wire [SNAPSHOT_W-1:0] encoded;

  genvar index;
  generate
    for (index = 0; index < WORDS; index = index + 1) begin : g_encode
      brn_secded_enc #(
          .DATA_W(32)
      ) u_encoder (
          .data(hk_data[32*index+:32]),
          .code(encoded[CODE_W*index+:CODE_W])
      );
    end
  endgenerate

  reg [SNAPSHOT_W-1:0] snapshot_reg;

  always @(posedge clk) begin
    if (start) snapshot_reg <= encoded;
    else if (advance) snapshot_reg <= {{CODE_W{1'b0}}, snapshot_reg[SNAPSHOT_W-1:CODE_W]};
  end

  // ---- Word decode ---------------------------------------------------------------

  // The front word and the one behind it are both decoded, so the word register is
  // loaded a tick ahead and the decoders stay off the path into the CRC
  wire [31:0] front_word;
  wire [31:0] second_word;
  wire        unused_front_corrected;
  wire        unused_front_uncorrectable;
  wire        unused_second_corrected;
  wire        unused_second_uncorrectable;

  brn_secded_dec #(
      .DATA_W(32)
  ) u_front_decoder (
      .code         (snapshot_reg[0+:CODE_W]),
      .data         (front_word),
      .corrected    (unused_front_corrected),
      .uncorrectable(unused_front_uncorrectable)
  );

  brn_secded_dec #(
      .DATA_W(32)
  ) u_second_decoder (
      .code         (snapshot_reg[CODE_W+:CODE_W]),
      .data         (second_word),
      .corrected    (unused_second_corrected),
      .uncorrectable(unused_second_uncorrectable)
  );

  reg [31:0] word_reg;

  always @(posedge clk) begin
    word_reg <= advance ? second_word : front_word;
  end

  assign word = word_reg;

endmodule
