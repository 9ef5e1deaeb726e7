// ============================================================================
// brn_ram_1p.v : one-port synchronous RAM, behavioral model
// ============================================================================

module brn_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              cs,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (cs && we) mem[addr] <= wdata;
  end

  always @(posedge clk) begin
    if (cs && !we) rdata_reg <= mem[addr];
  end

  assign rdata = rdata_reg;

endmodule
