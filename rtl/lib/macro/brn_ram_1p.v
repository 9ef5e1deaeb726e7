// ============================================================================
// brn_ram_1p.v : one-port synchronous RAM on SRAM macros or flops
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

  // ---- Macro selection -----------------------------------------------------

  localparam FLOP_LIMIT_BITS = 4096;
  localparam USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT_BITS) && (DEPTH <= 2048);

  localparam TILE_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 :
      (DEPTH <= 1024) ? 1024 : 2048;
  localparam TILE_ADDR_W = (TILE_DEPTH == 64) ? 6 : (TILE_DEPTH == 256) ? 8 :
      (TILE_DEPTH == 512) ? 9 : (TILE_DEPTH == 1024) ? 10 : 11;
  localparam TILE_W = (TILE_DEPTH == 256 && WIDTH <= 48) ? 48 : 64;
  localparam TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam PAD_W = TILES * TILE_W;

  genvar index;

  generate
    if (USE_MACRO) begin : g_macro

      // ---- Macro tiles -----------------------------------------------------

      wire [      PAD_W-1:0] wdata_pad;
      // Bits past WIDTH come from unused macro columns
      /* verilator lint_off UNUSEDSIGNAL */
      wire [      PAD_W-1:0] rdata_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [TILE_ADDR_W-1:0] tile_addr;

      for (index = 0; index < PAD_W; index = index + 1) begin : g_pad
        if (index < WIDTH) begin : g_used
          assign wdata_pad[index] = wdata[index];
        end else begin : g_tied
          assign wdata_pad[index] = 1'b0;
        end
      end

      for (index = 0; index < TILE_ADDR_W; index = index + 1) begin : g_addr
        if (index < ADDR_W) begin : g_used
          assign tile_addr[index] = addr[index];
        end else begin : g_tied
          assign tile_addr[index] = 1'b0;
        end
      end

      for (index = 0; index < TILES; index = index + 1) begin : g_tile
        brn_ram_1p_tile #(
            .TILE_DEPTH (TILE_DEPTH),
            .TILE_W     (TILE_W),
            .TILE_ADDR_W(TILE_ADDR_W)
        ) u_tile (
            .clk  (clk),
            .cs   (cs),
            .we   (we),
            .addr (tile_addr),
            .wdata(wdata_pad[index*TILE_W+:TILE_W]),
            .rdata(rdata_pad[index*TILE_W+:TILE_W])
        );
      end

      assign rdata = rdata_pad[WIDTH-1:0];

    end else begin : g_flops

      // ---- Flop array ------------------------------------------------------

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (cs && we) mem[addr] <= wdata;
      end

      always @(posedge clk) begin
        if (cs && !we) rdata_reg <= mem[addr];
      end

      assign rdata = rdata_reg;

    end
  endgenerate

endmodule
