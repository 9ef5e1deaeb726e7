// ============================================================================
// brn_err_report.v : registered error report in triplicated registers
// ============================================================================

`include "brn_defs.vh"

module brn_err_report #(
    parameter WIDTH = `BRN_ERR_COUNT_W
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             we,
    input  wire [WIDTH-1:0] corrected_next,
    input  wire [WIDTH-1:0] uncorrectable_next,
    output wire [WIDTH-1:0] corrected,
    output wire [WIDTH-1:0] uncorrectable
);

  // ---- Counts --------------------------------------------------------------

  /* verilator lint_off PINCONNECTEMPTY */
  brn_tmr_reg #(
      .WIDTH(WIDTH)
  ) u_corrected (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we),
      .wdata   (corrected_next),
      .q       (corrected),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH(WIDTH)
  ) u_uncorrectable (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we),
      .wdata   (uncorrectable_next),
      .q       (uncorrectable),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
