// ============================================================================
// brn_tmr_reg.v : self-correcting triplicated register
// ============================================================================

module brn_tmr_reg #(
    parameter             WIDTH       = 8,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             we,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] q,
    output wire             mismatch
);

  // ---- Copies --------------------------------------------------------------

  (* keep = "true", dont_touch = "true" *)
  reg [WIDTH-1:0] copy_a_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [WIDTH-1:0] copy_b_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [WIDTH-1:0] copy_c_reg;

  // ---- Voter ---------------------------------------------------------------

  // The voter may be buffered, so it keeps its name but not its cells
  (* keep = "true" *)
  wire [WIDTH-1:0] vote = (copy_a_reg & copy_b_reg) | (copy_b_reg & copy_c_reg) |
      (copy_a_reg & copy_c_reg);

  wire [WIDTH-1:0] copy_next = we ? wdata : vote;

  // Every copy reloads from the vote each cycle, so one upset lasts one cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_a_reg <= RESET_VALUE;
      copy_b_reg <= RESET_VALUE;
      copy_c_reg <= RESET_VALUE;
    end else begin
      copy_a_reg <= copy_next;
      copy_b_reg <= copy_next;
      copy_c_reg <= copy_next;
    end
  end

  assign q = vote;
  assign mismatch = (copy_a_reg != copy_b_reg) || (copy_b_reg != copy_c_reg);

endmodule
