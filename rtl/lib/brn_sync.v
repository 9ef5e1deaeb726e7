// ============================================================================
// brn_sync.v : multi-stage synchronizer chain
// ============================================================================

module brn_sync #(
    parameter             WIDTH       = 1,
    parameter             STAGES      = 2,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  (* async_reg = "true" *)
  reg [WIDTH-1:0] stage_reg[0:STAGES-1];

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < STAGES; index = index + 1) stage_reg[index] <= RESET_VALUE;
    end else begin
      stage_reg[0] <= d;
      for (index = 1; index < STAGES; index = index + 1) stage_reg[index] <= stage_reg[index-1];
    end
  end

  assign q = stage_reg[STAGES-1];

endmodule
