// ============================================================================
// brn_ram_2p.v : two-port synchronous RAM on SRAM macros or flops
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

  // ---- Macro selection -----------------------------------------------------

  localparam FLOP_LIMIT_BITS = 4096;
  localparam USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT_BITS) && (DEPTH > 64) && (DEPTH <= 1024);

  localparam TILE_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam TILE_ADDR_W = (TILE_DEPTH == 256) ? 8 : (TILE_DEPTH == 512) ? 9 : 10;
  localparam TILE_W = (WIDTH > 16) ? 32 : (WIDTH > 8 || TILE_DEPTH == 1024) ? 16 : 8;
  localparam TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam PAD_W = TILES * TILE_W;

  genvar index;

  generate
    if (USE_MACRO) begin : g_macro

      // ---- Macro tiles -----------------------------------------------------

      wire [      PAD_W-1:0] b_wdata_pad;
      // Bits past WIDTH come from unused macro columns
      /* verilator lint_off UNUSEDSIGNAL */
      wire [      PAD_W-1:0] a_rd_data_pad;
      wire [      PAD_W-1:0] b_rdata_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [TILE_ADDR_W-1:0] a_tile_addr;
      wire [TILE_ADDR_W-1:0] b_tile_addr;

      for (index = 0; index < PAD_W; index = index + 1) begin : g_pad
        if (index < WIDTH) begin : g_used
          assign b_wdata_pad[index] = b_wdata[index];
        end else begin : g_tied
          assign b_wdata_pad[index] = 1'b0;
        end
      end

      for (index = 0; index < TILE_ADDR_W; index = index + 1) begin : g_addr
        if (index < ADDR_W) begin : g_used
          assign a_tile_addr[index] = a_rd_addr[index];
          assign b_tile_addr[index] = b_addr[index];
        end else begin : g_tied
          assign a_tile_addr[index] = 1'b0;
          assign b_tile_addr[index] = 1'b0;
        end
      end

      for (index = 0; index < TILES; index = index + 1) begin : g_tile
        brn_ram_2p_tile #(
            .TILE_DEPTH (TILE_DEPTH),
            .TILE_W     (TILE_W),
            .TILE_ADDR_W(TILE_ADDR_W)
        ) u_tile (
            .clk      (clk),
            .a_rd_en  (a_rd_en),
            .a_rd_addr(a_tile_addr),
            .a_rd_data(a_rd_data_pad[index*TILE_W+:TILE_W]),
            .b_cs     (b_cs),
            .b_we     (b_we),
            .b_addr   (b_tile_addr),
            .b_wdata  (b_wdata_pad[index*TILE_W+:TILE_W]),
            .b_rdata  (b_rdata_pad[index*TILE_W+:TILE_W])
        );
      end

      assign a_rd_data = a_rd_data_pad[WIDTH-1:0];
      assign b_rdata   = b_rdata_pad[WIDTH-1:0];

    end else begin : g_flops

      // ---- Flop array ------------------------------------------------------

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] a_rd_data_reg;
      reg [WIDTH-1:0] b_rdata_reg;

      // Nonblocking update of mem, so a same-address write on B returns the old word
      always @(posedge clk) begin
        if (a_rd_en) a_rd_data_reg <= mem[a_rd_addr];
      end

      always @(posedge clk) begin
        if (b_cs && b_we) mem[b_addr] <= b_wdata;
      end

      always @(posedge clk) begin
        if (b_cs && !b_we) b_rdata_reg <= mem[b_addr];
      end

      assign a_rd_data = a_rd_data_reg;
      assign b_rdata   = b_rdata_reg;

    end
  endgenerate

endmodule
