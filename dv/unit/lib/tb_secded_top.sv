// ============================================================================
// tb_secded_top.sv : encoder and decoder side by side for testing
// ============================================================================

module tb_secded_top #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1),
    localparam int CODE_W  = DATA_W + CHECK_W + 1
) (
    input  logic [DATA_W-1:0] enc_data,
    output logic [CODE_W-1:0] enc_code,
    input  logic [CODE_W-1:0] dec_code,
    output logic [DATA_W-1:0] dec_data,
    output logic              dec_corrected,
    output logic              dec_uncorrectable
);

  brn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encoder (
      .data(enc_data),
      .code(enc_code)
  );

  brn_secded_dec #(
      .DATA_W(DATA_W)
  ) u_decoder (
      .code         (dec_code),
      .data         (dec_data),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

endmodule
