// ============================================================================
// brn_bnn_argmax.v : streaming winner and runner-up over class scores
// ============================================================================

`include "brn_defs.vh"

module brn_bnn_argmax (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      score_valid,
    input  wire                      score_event,
    input  wire [             3-1:0] score_row,
    input  wire [4*`BRN_SCORE_W-1:0] score_values,
    output wire                      final_valid,
    output wire                      final_event,
    output wire [  `BRN_CLASS_W-1:0] final_class,
    output wire [  `BRN_SCORE_W-1:0] final_best,
    output wire [  `BRN_SCORE_W-1:0] final_second,
    input  wire                      final_take,
    output wire                      busy
);

  localparam SCORE_W = `BRN_SCORE_W;
  localparam CLASS_W = `BRN_CLASS_W;
  localparam [2:0] LAST_CLASS_ROW = 3'd7;

  // Ties go to the first operand, so callers pass the lower class first
  function first_wins;
    input [SCORE_W-1:0] first;
    input [SCORE_W-1:0] second;
    begin
      first_wins = ($signed(first) >= $signed(second));
    end
  endfunction

  function [SCORE_W-1:0] larger;
    input [SCORE_W-1:0] first;
    input [SCORE_W-1:0] second;
    begin
      larger = first_wins(first, second) ? first : second;
    end
  endfunction

  wire [SCORE_W-1:0] score0 = score_values[0*SCORE_W+:SCORE_W];
  wire [SCORE_W-1:0] score1 = score_values[1*SCORE_W+:SCORE_W];
  wire [SCORE_W-1:0] score2 = score_values[2*SCORE_W+:SCORE_W];
  wire [SCORE_W-1:0] score3 = score_values[3*SCORE_W+:SCORE_W];

  // ---- Pairs ---------------------------------------------------------------------

  reg                pair_valid_reg;
  reg                pair_event_reg;
  reg  [        2:0] pair_row_reg;
  reg  [SCORE_W-1:0] low_win_reg;
  reg  [SCORE_W-1:0] low_lose_reg;
  reg                low_index_reg;
  reg  [SCORE_W-1:0] high_win_reg;
  reg  [SCORE_W-1:0] high_lose_reg;
  reg                high_index_reg;

  wire               low_first = first_wins(score0, score1);
  wire               high_first = first_wins(score2, score3);

  always @(posedge clk) begin
    if (!rst_n) pair_valid_reg <= 1'b0;
    else pair_valid_reg <= score_valid;
  end

  always @(posedge clk) begin
    if (score_valid) begin
      pair_event_reg <= score_event;
      pair_row_reg   <= score_row;
      low_win_reg    <= low_first ? score0 : score1;
      low_lose_reg   <= low_first ? score1 : score0;
      low_index_reg  <= !low_first;
      high_win_reg   <= high_first ? score2 : score3;
      high_lose_reg  <= high_first ? score3 : score2;
      high_index_reg <= !high_first;
    end
  end

  // ---- Row winner ----------------------------------------------------------------

  reg                row_valid_reg;
  reg                row_event_reg;
  reg  [        2:0] row_index_reg;
  reg  [CLASS_W-1:0] row_class_reg;
  reg  [SCORE_W-1:0] row_best_reg;
  reg  [SCORE_W-1:0] row_second_reg;

  wire               low_wins = first_wins(low_win_reg, high_win_reg);

  always @(posedge clk) begin
    if (!rst_n) row_valid_reg <= 1'b0;
    else row_valid_reg <= pair_valid_reg;
  end

  always @(posedge clk) begin
    if (pair_valid_reg) begin
      row_event_reg <= pair_event_reg;
      row_index_reg <= pair_row_reg;
      if (low_wins) begin
        row_class_reg  <= {pair_row_reg, 1'b0, low_index_reg};
        row_best_reg   <= low_win_reg;
        row_second_reg <= larger(low_lose_reg, high_win_reg);
      end else begin
        row_class_reg  <= {pair_row_reg, 1'b1, high_index_reg};
        row_best_reg   <= high_win_reg;
        row_second_reg <= larger(low_win_reg, high_lose_reg);
      end
    end
  end

  // ---- Running winner ------------------------------------------------------------

  reg                final_valid_reg;
  reg                running_event_reg;
  reg  [CLASS_W-1:0] running_class_reg;
  reg  [SCORE_W-1:0] running_best_reg;
  reg  [SCORE_W-1:0] running_second_reg;

  wire               row_first = (row_index_reg == 3'd0);
  wire               row_last = (row_index_reg == LAST_CLASS_ROW);
  wire               running_wins = first_wins(running_best_reg, row_best_reg);

  always @(posedge clk) begin
    if (row_valid_reg) begin
      running_event_reg <= row_event_reg;
      if (row_first || !running_wins) begin
        running_class_reg <= row_class_reg;
        running_best_reg  <= row_best_reg;
      end
      if (row_first) running_second_reg <= row_second_reg;
      else if (running_wins) running_second_reg <= larger(running_second_reg, row_best_reg);
      else running_second_reg <= larger(running_best_reg, row_second_reg);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) final_valid_reg <= 1'b0;
    else if (row_valid_reg && row_last) final_valid_reg <= 1'b1;
    else if (final_take) final_valid_reg <= 1'b0;
  end

  assign final_valid = final_valid_reg;
  assign final_event = running_event_reg;
  assign final_class = running_class_reg;
  assign final_best = running_best_reg;
  assign final_second = running_second_reg;

  assign busy = pair_valid_reg || row_valid_reg || final_valid_reg;

endmodule
