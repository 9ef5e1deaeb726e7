// ============================================================================
// brn_period_checker.sv : no period mixes images, at the top level
// ============================================================================

`include "brn_defs.vh"

module brn_period_checker (
    input logic clk,
    input logic rst_n,
    input logic boundary_pulse,
    input logic cur_parity,
    input logic cur_bank,
    input logic half_closed_valid,
    input logic half_closed_parity,
    input logic evt_valid,
    input logic evt_ready,
    input logic evt_bank,
    input logic evt_parity,
    input logic feat_valid,
    input logic feat_ready,
    input logic feat_bank,
    input logic feat_parity,
    input logic cfg_wr_valid,
    input logic cfg_wr_ready,
    input logic cfg_wr_bank,
    input logic reload_req_valid,
    input logic reload_req_ready,
    input logic reload_done_valid
);

  // ---- Period record -----------------------------------------------------------

  // Each half is open from the boundary that starts its period until it closes,
  // and keeps the bank that was in force at that boundary.
  logic [1:0] open_reg;
  logic [1:0] bank_reg;
  logic       reload_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg   <= 2'b00;
      bank_reg   <= 2'b00;
      reload_reg <= 1'b0;
    end else begin
      if (boundary_pulse) begin
        open_reg[cur_parity] <= 1'b1;
        bank_reg[cur_parity] <= cur_bank;
      end
      if (half_closed_valid) open_reg[half_closed_parity] <= 1'b0;
      if (reload_req_valid && reload_req_ready) reload_reg <= 1'b1;
      else if (reload_done_valid) reload_reg <= 1'b0;
    end
  end

  // ---- Properties ----------------------------------------------------------------

  // An event leaves the coincidence unit and enters the classifier tagged with the
  // bank of its half's period, while that half is still open.
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt_ready |-> open_reg[evt_parity] && bank_reg[evt_parity] == evt_bank)
  else
    $error("event of parity %0d and bank %0d outside the record of its half", evt_parity, evt_bank);

  assert property (@(posedge clk) disable iff (!rst_n)
      feat_valid && feat_ready |-> open_reg[feat_parity] && bank_reg[feat_parity] == feat_bank)
  else
    $error(
        "classifier input of parity %0d and bank %0d outside the record of its half",
        feat_parity,
        feat_bank
    );

  // Outside a region reload, no table or network word is written into a bank that
  // an open period uses.
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_valid && cfg_wr_ready && !reload_reg |->
      !(open_reg[0] && bank_reg[0] == cfg_wr_bank) && !(open_reg[1] && bank_reg[1] == cfg_wr_bank))
  else $error("configuration write into bank %0d of an open period", cfg_wr_bank);

  // A bank is recorded again only after its half closed
  assert property (@(posedge clk) disable iff (!rst_n) boundary_pulse |-> !open_reg[cur_parity])
  else $error("boundary into half %0d, which is still open", cur_parity);

endmodule
