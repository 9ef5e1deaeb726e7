// ============================================================================
// brn_fifo.v : synchronous FIFO on flop storage
// ============================================================================

module brn_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3,
    parameter TMR     = 0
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

  function integer pointer_bits;
    input integer depth;
    integer bits;
    begin
      bits = 1;
      while ((1 << bits) < depth) bits = bits + 1;
      pointer_bits = bits;
    end
  endfunction

  localparam PTR_W = pointer_bits(DEPTH);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];

  reg  [  WIDTH-1:0] slot_reg                  [0:DEPTH-1];
  wire [  PTR_W-1:0] wr_ptr;
  reg  [  PTR_W-1:0] wr_ptr_next;
  wire [  PTR_W-1:0] rd_ptr;
  reg  [  PTR_W-1:0] rd_ptr_next;
  wire [COUNT_W-1:0] count_value;
  reg  [COUNT_W-1:0] count_next;

  // The plain registers stay at module level, where testbenches and proofs name them.
  // With TMR they are neither loaded nor read.
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                not_full_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

  // ---- Handshake -----------------------------------------------------------

  wire               not_full;

  // s_ready is a registered not-full flag, so it ignores m_ready and is low in reset
  wire               push = s_valid && s_ready;
  wire               pop = m_valid && m_ready;

  assign s_ready = not_full;
  assign m_valid = (count_value != {COUNT_W{1'b0}});
  assign m_data  = slot_reg[rd_ptr];
  assign count   = count_value;

  // ---- Pointers and count --------------------------------------------------

  always @* begin
    wr_ptr_next = wr_ptr;
    rd_ptr_next = rd_ptr;
    count_next  = count_value;

    if (push) wr_ptr_next = (wr_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;

    if (pop) rd_ptr_next = (rd_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;

    if (push && !pop) count_next = count_value + 1'b1;
    else if (pop && !push) count_next = count_value - 1'b1;

    // An empty FIFO holds no word, so both pointers restart at slot 0. This ends the
    // effect of an upset in a pointer or the count once the FIFO drains.
    if (count_next == {COUNT_W{1'b0}}) begin
      wr_ptr_next = {PTR_W{1'b0}};
      rd_ptr_next = {PTR_W{1'b0}};
    end
  end

  generate
    if (TMR != 0) begin : g_tmr
      /* verilator lint_off PINCONNECTEMPTY */  // the voter repairs a copy by itself
      brn_tmr_reg #(
          .WIDTH      (PTR_W),
          .RESET_VALUE({PTR_W{1'b0}})
      ) u_wr_ptr (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (1'b1),
          .wdata   (wr_ptr_next),
          .q       (wr_ptr),
          .mismatch()
      );

      brn_tmr_reg #(
          .WIDTH      (PTR_W),
          .RESET_VALUE({PTR_W{1'b0}})
      ) u_rd_ptr (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (1'b1),
          .wdata   (rd_ptr_next),
          .q       (rd_ptr),
          .mismatch()
      );

      brn_tmr_reg #(
          .WIDTH      (COUNT_W),
          .RESET_VALUE({COUNT_W{1'b0}})
      ) u_count (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (1'b1),
          .wdata   (count_next),
          .q       (count_value),
          .mismatch()
      );

      brn_tmr_reg #(
          .WIDTH      (1),
          .RESET_VALUE(1'b0)
      ) u_not_full (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (1'b1),
          .wdata   (count_next != FULL_COUNT),
          .q       (not_full),
          .mismatch()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end else begin : g_plain
      always @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_reg   <= {PTR_W{1'b0}};
          rd_ptr_reg   <= {PTR_W{1'b0}};
          count_reg    <= {COUNT_W{1'b0}};
          not_full_reg <= 1'b0;
        end else begin
          wr_ptr_reg   <= wr_ptr_next;
          rd_ptr_reg   <= rd_ptr_next;
          count_reg    <= count_next;
          not_full_reg <= (count_next != FULL_COUNT);
        end
      end

      assign wr_ptr      = wr_ptr_reg;
      assign rd_ptr      = rd_ptr_reg;
      assign count_value = count_reg;
      assign not_full    = not_full_reg;
    end
  endgenerate

  // ---- Storage -------------------------------------------------------------

  always @(posedge clk) begin
    if (push) slot_reg[wr_ptr] <= s_data;
  end

endmodule
