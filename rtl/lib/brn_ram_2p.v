// ============================================================================
// brn_ram_2p.v : two-port synchronous RAM, behavioral model
// ============================================================================

module brn_ram_2p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              a_rd_en,
    input  wire [ADDR_W-1:0] a_rd_addr,
    output wire [ WIDTH-1:0] a_rd_data,
    input  wire              b_cs,
    input  wire              b_we,
    input  wire [ADDR_W-1:0] b_addr,
    input  wire [ WIDTH-1:0] b_wdata,
    output wire [ WIDTH-1:0] b_rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] a_rd_data_reg;
  reg [WIDTH-1:0] b_rdata_reg;

  // ---- Port A, read only ---------------------------------------------------

  // Nonblocking update of mem, so a same-address write on B returns the old word
  always @(posedge clk) begin
    if (a_rd_en) a_rd_data_reg <= mem[a_rd_addr];
  end

  assign a_rd_data = a_rd_data_reg;

  // ---- Port B, read and write ----------------------------------------------

  always @(posedge clk) begin
    if (b_cs && b_we) mem[b_addr] <= b_wdata;
  end

  always @(posedge clk) begin
    if (b_cs && !b_we) b_rdata_reg <= mem[b_addr];
  end

  assign b_rdata = b_rdata_reg;

endmodule
