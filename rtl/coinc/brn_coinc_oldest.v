// ============================================================================
// brn_coinc_oldest.v : oldest-first grant over the assembly slots
// ============================================================================

module brn_coinc_oldest #(
    parameter NUM_SLOTS = 16
) (
    input  wire [          NUM_SLOTS-1:0] request,
    input  wire [NUM_SLOTS*NUM_SLOTS-1:0] older_flat,
    output wire [          NUM_SLOTS-1:0] grant
);

  // Bit k*NUM_SLOTS+s of older_flat is set when slot k was allocated before
  // slot s. The diagonal is 0, so a slot never beats itself.
  wire [NUM_SLOTS-1:0] by_age;

  genvar slot;
  genvar other;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
      wire [NUM_SLOTS-1:0] beaten;
      for (other = 0; other < NUM_SLOTS; other = other + 1) begin : g_other
        assign beaten[other] = request[other] && older_flat[other*NUM_SLOTS+slot];
      end
      assign by_age[slot] = request[slot] && !(|beaten);
    end
  endgenerate

  // An upset in the age order can leave a cycle in which every request is beaten.
  // The lowest request then wins, so a grant is never withheld.
  wire [NUM_SLOTS-1:0] lowest = request & (~request + {{(NUM_SLOTS - 1) {1'b0}}, 1'b1});

  assign grant = (|by_age) ? by_age : lowest;

endmodule
