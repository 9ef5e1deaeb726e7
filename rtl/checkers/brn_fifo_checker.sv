// ============================================================================
// brn_fifo_checker.sv : handshake and occupancy assertions for brn_fifo
// ============================================================================

module brn_fifo_checker #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // ---- Occupancy -----------------------------------------------------------

  // Only where the count field can hold a value past the depth
  if ((1 << COUNT_W) - 1 > DEPTH) begin : g_count_range
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
    else $error("brn_fifo: count %0d over depth %0d", count, DEPTH);
  end

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH))
  else $error("brn_fifo: push accepted while full");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !m_valid)
  else $error("brn_fifo: m_valid while empty");

  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> m_valid)
  else $error("brn_fifo: m_valid low while holding data");

  count_tracks_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("brn_fifo: count does not follow push and pop");

  // ---- Data ----------------------------------------------------------------

  output_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("brn_fifo: output word changed before it was taken");

  first_word_falls_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && count == '0 |=> m_valid && m_data == $past(
      s_data
  ))
  else $error("brn_fifo: word pushed into empty FIFO not at the output");

  // ---- Source side ---------------------------------------------------------

  source_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("brn_fifo: source dropped or changed a word before it was taken");

endmodule
