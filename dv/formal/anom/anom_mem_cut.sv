// ============================================================================
// anom_mem_cut.sv : anomaly memory cut with a free read word
// ============================================================================

// Replaces brn_row_mem in the anomaly link proof. Every output is free in every tick,
// except that initialization, once done, stays done.
module brn_row_mem #(
    parameter SCRUB_EN = 1,
    parameter GROUPS   = 1,
    parameter DEPTH    = 128,
    parameter ADDR_W   = 7,
    parameter WORD_W   = 209
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  init_done,
    input  logic                  s_read_valid,
    output logic                  s_read_ready,
    input  logic [    ADDR_W-1:0] s_read_addr,
    output logic                  rsp_valid,
    output logic [GROUPS*128-1:0] rsp_weights,
    output logic [        64-1:0] rsp_thresholds,
    output logic                  rsp_corrected,
    output logic                  rsp_uncorrectable,
    input  logic                  s_write_valid,
    output logic                  s_write_ready,
    input  logic [    ADDR_W-1:0] s_write_addr,
    input  logic [GROUPS*128-1:0] s_write_weights,
    input  logic [        64-1:0] s_write_thresholds,
    input  logic                  s_scrub_valid,
    output logic                  s_scrub_ready,
    input  logic [    ADDR_W-1:0] s_scrub_addr,
    output logic                  scrub_rsp_valid,
    output logic [    ADDR_W-1:0] scrub_rsp_addr,
    output logic                  scrub_rsp_corrected,
    output logic                  scrub_rsp_uncorrectable,
    output logic                  scrub_waiting,
    output logic                  cs_active
);

  // Left undriven, so the proof script makes them free
  logic              free_init;
  logic [       9:0] free_flags;
  logic [ADDR_W-1:0] free_addr;
  logic              init_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) init_reg <= 1'b0;
    else if (free_init) init_reg <= 1'b1;
  end

  assign init_done               = init_reg;
  assign s_read_ready            = free_flags[0];
  assign rsp_valid               = free_flags[1];
  assign rsp_corrected           = free_flags[2];
  assign rsp_uncorrectable       = free_flags[3];
  assign s_write_ready           = free_flags[4];
  assign s_scrub_ready           = free_flags[5];
  assign scrub_rsp_valid         = free_flags[6];
  assign scrub_rsp_corrected     = free_flags[7];
  assign scrub_rsp_uncorrectable = free_flags[8];
  assign scrub_waiting           = free_flags[9];
  assign cs_active               = free_flags[0];
  assign scrub_rsp_addr          = free_addr;

  logic [GROUPS*128-1:0] free_weights;
  logic [        64-1:0] free_thresholds;

  assign rsp_weights    = free_weights;
  assign rsp_thresholds = free_thresholds;

endmodule
