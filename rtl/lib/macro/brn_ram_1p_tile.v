// ============================================================================
// brn_ram_1p_tile.v : one IHP SG13G2 one-port SRAM macro
// ============================================================================

module brn_ram_1p_tile #(
    parameter TILE_DEPTH  = 512,
    parameter TILE_W      = 64,
    parameter TILE_ADDR_W = 9
) (
    input  wire                   clk,
    input  wire                   cs,
    input  wire                   we,
    input  wire [TILE_ADDR_W-1:0] addr,
    input  wire [     TILE_W-1:0] wdata,
    output wire [     TILE_W-1:0] rdata
);

  // BIST pins are tied off and A_DLY keeps the default timing setting
  generate
    if (TILE_DEPTH == 64 && TILE_W == 64) begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (cs),
          .A_WEN      (cs && we),
          .A_REN      (cs && !we),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({TILE_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
          .A_BIST_DIN ({TILE_W{1'b0}}),
          .A_BIST_BM  ({TILE_W{1'b0}})
      );
    end else if (TILE_DEPTH == 256 && TILE_W == 48) begin : g_256x48
      RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (cs),
          .A_WEN      (cs && we),
          .A_REN      (cs && !we),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({TILE_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
          .A_BIST_DIN ({TILE_W{1'b0}}),
          .A_BIST_BM  ({TILE_W{1'b0}})
      );
    end else if (TILE_DEPTH == 256 && TILE_W == 64) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (cs),
          .A_WEN      (cs && we),
          .A_REN      (cs && !we),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({TILE_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
          .A_BIST_DIN ({TILE_W{1'b0}}),
          .A_BIST_BM  ({TILE_W{1'b0}})
      );
    end else if (TILE_DEPTH == 512 && TILE_W == 64) begin : g_512x64
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (cs),
          .A_WEN      (cs && we),
          .A_REN      (cs && !we),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({TILE_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
          .A_BIST_DIN ({TILE_W{1'b0}}),
          .A_BIST_BM  ({TILE_W{1'b0}})
      );
    end else if (TILE_DEPTH == 1024 && TILE_W == 64) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (cs),
          .A_WEN      (cs && we),
          .A_REN      (cs && !we),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({TILE_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
          .A_BIST_DIN ({TILE_W{1'b0}}),
          .A_BIST_BM  ({TILE_W{1'b0}})
      );
    end else if (TILE_DEPTH == 2048 && TILE_W == 64) begin : g_2048x64
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (cs),
          .A_WEN      (cs && we),
          .A_REN      (cs && !we),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({TILE_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
          .A_BIST_DIN ({TILE_W{1'b0}}),
          .A_BIST_BM  ({TILE_W{1'b0}})
      );
    end else begin : g_unsupported
      // Elaboration stops here, the wrapper never asks for another geometry
      brn_ram_1p_tile_geometry_not_supported u_error ();
    end
  endgenerate

endmodule
