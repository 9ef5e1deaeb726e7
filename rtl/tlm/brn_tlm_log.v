// ============================================================================
// brn_tlm_log.v : event-log intake, time stamps and overflow count
// ============================================================================

`include "brn_defs.vh"

module brn_tlm_log #(
    parameter SOURCES = `BRN_NUM_LOG_SOURCES
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [                 `BRN_MTIME_W-1:0] mission_time,
    input  wire [                      SOURCES-1:0] s_log_valid,
    output reg  [                      SOURCES-1:0] s_log_ready,
    input  wire [     SOURCES*`BRN_LOG_W_ENTRY-1:0] s_log_data,
    input  wire                                     own_valid,
    input  wire [             `BRN_LOG_W_ENTRY-1:0] own_data,
    output wire                                     entry_valid,
    input  wire                                     entry_pop,
    output wire [`BRN_MTIME_W+`BRN_LOG_W_ENTRY-1:0] entry_data,
    output wire [                              5:0] entry_count,
    output wire                                     log_drop_pulse,
    output wire                                     busy
);

  localparam ENTRY_W = `BRN_LOG_W_ENTRY;
  localparam STAMPED_W = `BRN_MTIME_W + ENTRY_W;
  localparam ARG_W = `BRN_LOG_ARG_W;
  localparam DEPTH = 32;
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] FULL_COUNT = 6'd32;
  localparam [ARG_W-1:0] DROP_MAX = {ARG_W{1'b1}};

  // ---- Pending entries of this unit and the drop count -----------------------

  reg                   own_pending_reg;
  reg                   own_pending_next;
  reg     [ENTRY_W-1:0] own_entry_reg;
  reg     [  ARG_W-1:0] drop_count_reg;
  reg     [  ARG_W-1:0] drop_count_next;
  reg                   drop_pulse_reg;
  reg                   drop_pulse_next;

  // ---- Intake ----------------------------------------------------------------

  // Every tick takes at most one entry. With room, the overflow report goes
  // first, then this unit's own entry, then the lowest source. When the FIFO
  // is full the entry is still taken from its source, dropped and counted. In
  // the first tick after reset the FIFO is not ready but not full, and nothing
  // is taken, so the sources hold their entries.
  wire                  room;
  wire    [COUNT_W-1:0] count;
  wire                  full = count == FULL_COUNT;
  wire                  take_ok = room || full;
  reg                   push;
  reg     [ENTRY_W-1:0] push_entry;
  reg                   source_found;
  integer               source;

  always @* begin
    s_log_ready      = {SOURCES{1'b0}};
    push             = 1'b0;
    push_entry       = {`BRN_EV_LOG_OVERFLOW, drop_count_reg};
    own_pending_next = own_pending_reg || own_valid;
    drop_count_next  = drop_count_reg;
    drop_pulse_next  = 1'b0;
    source_found     = 1'b0;

    if (room && (drop_count_reg != {ARG_W{1'b0}})) begin
      push            = 1'b1;
      drop_count_next = {ARG_W{1'b0}};
    end else if (own_pending_reg && take_ok) begin
      own_pending_next = own_valid;
      if (room) begin
        push       = 1'b1;
        push_entry = own_entry_reg;
      end else begin
        drop_pulse_next = 1'b1;
      end
    end else if (take_ok) begin
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (!source_found && s_log_valid[source]) begin
          source_found        = 1'b1;
          s_log_ready[source] = 1'b1;
          push_entry          = s_log_data[source*ENTRY_W+:ENTRY_W];
        end
      end
      if (source_found) begin
        if (room) push = 1'b1;
        else drop_pulse_next = 1'b1;
      end
    end

    if (drop_pulse_next && (drop_count_reg != DROP_MAX)) drop_count_next = drop_count_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      own_pending_reg <= 1'b0;
      drop_count_reg  <= {ARG_W{1'b0}};
      drop_pulse_reg  <= 1'b0;
    end else begin
      own_pending_reg <= own_pending_next;
      drop_count_reg  <= drop_count_next;
      drop_pulse_reg  <= drop_pulse_next;
    end
  end

  always @(posedge clk) begin
    if (own_valid) own_entry_reg <= own_data;
  end

  // ---- Entry FIFO ------------------------------------------------------------

  brn_fifo #(
      .WIDTH  (STAMPED_W),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_entries (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(room),
      .s_data ({mission_time, push_entry}),
      .m_valid(entry_valid),
      .m_ready(entry_pop),
      .m_data (entry_data),
      .count  (count)
  );

  assign entry_count = count;
  assign log_drop_pulse = drop_pulse_reg;

  assign busy = entry_valid || own_pending_reg || (drop_count_reg != {ARG_W{1'b0}}) ||
      drop_pulse_reg;

endmodule
