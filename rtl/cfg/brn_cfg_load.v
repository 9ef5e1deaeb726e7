// ============================================================================
// brn_cfg_load.v : image read and safe-set write for the jobs
// ============================================================================

`include "brn_defs.vh"

module brn_cfg_load (
    input  wire                     clk,
    input  wire                     rst_n,
    // Control from the jobs
    input  wire                     start,
    input  wire                     start_safe,
    input  wire [`BRN_SOURCE_W-1:0] source,
    input  wire                     running,
    // Sequencer
    output wire                     seq_req_valid,
    output wire [             23:0] seq_req_addr,
    output wire [             16:0] seq_req_count,
    output wire                     seq_abort,
    input  wire                     seq_done,
    input  wire                     seq_timeout,
    // Parser
    output wire                     parse_start,
    output wire [              1:0] parse_mode,
    output wire                     parse_abort,
    input  wire                     parse_done,
    input  wire [              2:0] parse_result,
    // Outcome
    output wire                     parsed,
    output wire                     finished,
    output wire                     timed_out,
    output wire [              2:0] result
);

  // ---- Codes ------------------------------------------------------------------

  localparam [1:0] MODE_IMAGE = 2'd0;
  localparam [1:0] MODE_SAFE = 2'd2;

  localparam [2:0] RESULT_NONE = 3'd0;
  localparam [2:0] RESULT_GOOD = 3'd1;
  localparam [2:0] RESULT_TIMEOUT = 3'd5;

  localparam [16:0] IMAGE_COUNT = `BRN_IMAGE_BYTES;

  // ---- Progress of the read -------------------------------------------------------

  reg parse_seen_reg;
  reg seq_seen_reg;
  reg timeout_seen_reg;
  reg abort_sent_reg;
  reg [2:0] result_reg;

  // A bad header or CRC stops the read after the byte in flight.
  wire both_seen = parse_seen_reg && seq_seen_reg;
  wire stop_read = running && !timeout_seen_reg && !both_seen && parse_seen_reg &&
      (result_reg != RESULT_GOOD) && !abort_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      parse_seen_reg   <= 1'b0;
      seq_seen_reg     <= 1'b0;
      timeout_seen_reg <= 1'b0;
      abort_sent_reg   <= 1'b0;
      result_reg       <= RESULT_NONE;
    end else begin
      parse_seen_reg   <= !(start || start_safe) && (parse_seen_reg || parse_done);
      seq_seen_reg     <= !start && (seq_seen_reg || seq_done);
      timeout_seen_reg <= !start && (timeout_seen_reg || (seq_done && seq_timeout));
      abort_sent_reg   <= !start && (abort_sent_reg || stop_read);
      if (running && timeout_seen_reg) result_reg <= RESULT_TIMEOUT;
      else if (running && parse_done) result_reg <= parse_result;
    end
  end

  // ---- Outputs ----------------------------------------------------------------

  // Images are read from the start of their slot.
  assign seq_req_valid = start;
  assign seq_req_addr = (source == `BRN_SOURCE_B) ? `BRN_IMAGE_B_ADDR : `BRN_IMAGE_A_ADDR;
  assign seq_req_count = IMAGE_COUNT;
  assign seq_abort = stop_read;
  assign parse_start = start || start_safe;
  assign parse_mode = start_safe ? MODE_SAFE : MODE_IMAGE;
  assign parse_abort = running && timeout_seen_reg;
  assign parsed = parse_seen_reg;
  assign finished = both_seen;
  assign timed_out = timeout_seen_reg;
  assign result = result_reg;

endmodule
