// ============================================================================
// brn_shaper_queue.v : result queue with triplicated pointers
// ============================================================================

module brn_shaper_queue #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 8,
    parameter COUNT_W = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  // The occupancy is the pointer difference, so no separate count can disagree with the
  // pointers. DEPTH must be a power of two and COUNT_W its width plus one.
  localparam PTR_W = COUNT_W;
  localparam ADDR_W = COUNT_W - 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];

  // ---- Pointers ----------------------------------------------------------------

  wire [PTR_W-1:0] wr_ptr;
  wire [PTR_W-1:0] rd_ptr;
  wire [PTR_W-1:0] occupancy = wr_ptr - rd_ptr;
  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  // Copy mismatches repair themselves in the next tick and are not reported
  wire             wr_mismatch;
  wire             rd_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_tmr_reg #(
      .WIDTH      (PTR_W),
      .RESET_VALUE({PTR_W{1'b0}})
  ) u_wr_ptr (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (push),
      .wdata   (wr_ptr + 1'b1),
      .q       (wr_ptr),
      .mismatch(wr_mismatch)
  );

  brn_tmr_reg #(
      .WIDTH      (PTR_W),
      .RESET_VALUE({PTR_W{1'b0}})
  ) u_rd_ptr (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (pop),
      .wdata   (rd_ptr + 1'b1),
      .q       (rd_ptr),
      .mismatch(rd_mismatch)
  );

  // s_ready is a registered not-full flag, low in reset
  wire [PTR_W-1:0] occupancy_next = occupancy + {{(PTR_W - 1) {1'b0}}, push} -
      {{(PTR_W - 1) {1'b0}}, pop};
  reg not_full_reg;

  always @(posedge clk) begin
    if (!rst_n) not_full_reg <= 1'b0;
    else not_full_reg <= (occupancy_next != FULL_COUNT);
  end

  // ---- Storage -------------------------------------------------------------------

  reg [WIDTH-1:0] slot_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (push) slot_reg[wr_ptr[ADDR_W-1:0]] <= s_data;
  end

  assign s_ready = not_full_reg;
  assign m_valid = (occupancy != {COUNT_W{1'b0}});
  assign m_data  = slot_reg[rd_ptr[ADDR_W-1:0]];
  assign count   = occupancy;

endmodule
