// ============================================================================
// brn_fifo.v : synchronous FIFO on flop storage
// ============================================================================

module brn_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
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
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] wr_ptr_next;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;

  // ---- Handshake -----------------------------------------------------------

  reg                not_full_reg;

  // s_ready is a registered not-full flag, so it ignores m_ready and is low in reset
  wire               push = s_valid && s_ready;
  wire               pop = m_valid && m_ready;

  assign s_ready = not_full_reg;
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = slot_reg[rd_ptr_reg];
  assign count   = count_reg;

  // ---- Pointers and count --------------------------------------------------

  always @* begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;

    if (push) wr_ptr_next = (wr_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;

    if (pop) rd_ptr_next = (rd_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;

    if (push && !pop) count_next = count_reg + 1'b1;
    else if (pop && !push) count_next = count_reg - 1'b1;

    // An upset pointer would misorder the words for good, so an emptied FIFO puts
    // the read pointer back on the write pointer.
    if (count_next == {COUNT_W{1'b0}}) rd_ptr_next = wr_ptr_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      not_full_reg <= 1'b0;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg <= count_next;
      not_full_reg <= (count_next != FULL_COUNT);
    end
  end

  // ---- Storage -------------------------------------------------------------

  always @(posedge clk) begin
    if (push) slot_reg[wr_ptr_reg] <= s_data;
  end

endmodule
