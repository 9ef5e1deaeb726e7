// ============================================================================
// brn_hist_pipe.v : counter read-modify-write pipeline with forwarding
// ============================================================================

`include "brn_defs.vh"

module brn_hist_pipe (
    input  wire                         clk,
    input  wire                         rst_n,
    output wire                         init_done,
    output wire                         issue_ok,
    output wire                         readout_credit,
    input  wire                         issue_valid,
    input  wire [                  6:0] issue_addr,
    input  wire [   `BRN_COUNTER_W-1:0] issue_amount,
    input  wire                         issue_clear,
    input  wire                         issue_fate,
    input  wire                         issue_scrub,
    output wire [                  1:0] inflight_fate,
    output wire [ 2*`BRN_COUNTER_W-1:0] retire_add,
    output wire                         clear_last_retired,
    output wire                         ue_valid,
    output wire [                  6:0] ue_addr,
    output wire                         scrub_rsp_valid,
    output wire [                  6:0] scrub_rsp_addr,
    output wire                         fn_corrected,
    output wire                         fn_uncorrectable,
    output wire                         scrub_rsp_corrected,
    output wire                         scrub_rsp_uncorrectable,
    input  wire                         map_clear_valid,
    input  wire                         map_clear_parity,
    input  wire                         readout_start,
    output wire                         m_cnt_valid,
    input  wire                         m_cnt_ready,
    output wire [   `BRN_COUNTER_W-1:0] m_cnt_data,
    output wire                         m_cnt_last,
    output wire [`BRN_NUM_COUNTERS-1:0] m_cnt_invalid,
    output wire                         sram_select,
    output wire                         busy
);

  localparam ADDR_W = 7;
  localparam DEPTH = 2 * `BRN_NUM_COUNTERS;
  localparam CNT_W = `BRN_COUNTER_W;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam [OUT_COUNT_W-1:0] OUT_DEPTH_COUNT = OUT_DEPTH;
  localparam integer LAST_COUNTER_INDEX = `BRN_NUM_COUNTERS - 1;
  localparam [`BRN_COUNTER_IDX_W-1:0] LAST_COUNTER = LAST_COUNTER_INDEX[`BRN_COUNTER_IDX_W-1:0];

  // ---- Stage registers -------------------------------------------------------

  reg               r1_valid_reg;
  reg  [ADDR_W-1:0] r1_addr_reg;
  reg  [ CNT_W-1:0] r1_amount_reg;
  reg               r1_clear_reg;
  reg               r1_fate_reg;
  reg               r1_scrub_reg;

  reg               r2_valid_reg;
  reg  [ADDR_W-1:0] r2_addr_reg;
  reg  [ CNT_W-1:0] r2_amount_reg;
  reg               r2_clear_reg;
  reg               r2_fate_reg;
  reg               r2_scrub_reg;

  reg               c_valid_reg;
  reg  [ADDR_W-1:0] c_addr_reg;
  reg  [ CNT_W-1:0] c_amount_reg;
  reg               c_clear_reg;
  reg               c_fate_reg;
  reg               c_scrub_reg;
  reg  [ CNT_W-1:0] c_data_reg;
  reg               c_from_write_reg;
  reg               c_from_written_reg;
  reg               c_from_older_reg;

  reg               w_valid_reg;
  reg  [ADDR_W-1:0] w_addr_reg;
  reg  [ CNT_W-1:0] w_data_reg;
  reg               w_clear_reg;
  reg               w_fate_reg;

  reg               written_valid_reg;
  reg  [ADDR_W-1:0] written_addr_reg;
  reg  [ CNT_W-1:0] written_data_reg;
  reg  [ CNT_W-1:0] older_data_reg;

  reg  [ CNT_W-1:0] retire_add_reg     [0:1];

  // ---- Counter memory --------------------------------------------------------

  // The port writes in the tick an access leaves the compute stage, so a read
  // can only be issued in a tick with no write.
  wire              ram_ready;
  // The response tick is known from the stage registers, the checker compares
  /* verilator lint_off UNUSEDSIGNAL */
  wire              rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ CNT_W-1:0] rsp_data;
  wire              rsp_corrected;
  wire              rsp_uncorrectable;

  assign issue_ok = ram_ready && !w_valid_reg;

  wire              issue_fire = issue_valid && issue_ok;

  // Scrub port of the wrapper stays unused: counter words are scrubbed as an
  // add of zero through this pipeline.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              wrapper_scrub_ready;
  wire              wrapper_scrub_rsp_valid;
  wire [ADDR_W-1:0] wrapper_scrub_rsp_addr;
  wire              wrapper_scrub_rsp_corrected;
  wire              wrapper_scrub_rsp_uncorrectable;
  wire              wrapper_scrub_waiting;
  wire              wrapper_scrub_urgent;
  /* verilator lint_on UNUSEDSIGNAL */

  brn_ecc_ram_1p #(
      .DATA_W  (CNT_W),
      .DEPTH   (DEPTH),
      .ADDR_W  (ADDR_W),
      .SCRUB_EN(0)
  ) u_counters (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .s_req_valid            (w_valid_reg || issue_fire),
      .s_req_ready            (ram_ready),
      .s_req_we               (w_valid_reg),
      .s_req_addr             (w_valid_reg ? w_addr_reg : issue_addr),
      .s_req_wdata            (w_data_reg),
      .rsp_valid              (rsp_valid),
      .rsp_data               (rsp_data),
      .rsp_corrected          (rsp_corrected),
      .rsp_uncorrectable      (rsp_uncorrectable),
      .s_scrub_valid          (1'b0),
      .s_scrub_ready          (wrapper_scrub_ready),
      .s_scrub_addr           ({ADDR_W{1'b0}}),
      .scrub_rsp_valid        (wrapper_scrub_rsp_valid),
      .scrub_rsp_addr         (wrapper_scrub_rsp_addr),
      .scrub_rsp_corrected    (wrapper_scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(wrapper_scrub_rsp_uncorrectable),
      .scrub_waiting          (wrapper_scrub_waiting),
      .scrub_urgent           (wrapper_scrub_urgent),
      .cs_active              (sram_select)
  );

  // ---- Read stages -----------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg      <= 1'b0;
      r2_valid_reg      <= 1'b0;
      c_valid_reg       <= 1'b0;
      w_valid_reg       <= 1'b0;
      written_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg      <= issue_fire;
      r2_valid_reg      <= r1_valid_reg;
      c_valid_reg       <= r2_valid_reg;
      w_valid_reg       <= c_valid_reg;
      written_valid_reg <= w_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (issue_fire) begin
      r1_addr_reg   <= issue_addr;
      r1_amount_reg <= issue_amount;
      r1_clear_reg  <= issue_clear;
      r1_fate_reg   <= issue_fate;
      r1_scrub_reg  <= issue_scrub;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      r2_addr_reg   <= r1_addr_reg;
      r2_amount_reg <= r1_amount_reg;
      r2_clear_reg  <= r1_clear_reg;
      r2_fate_reg   <= r1_fate_reg;
      r2_scrub_reg  <= r1_scrub_reg;
    end
  end

  // ---- Decode stage ----------------------------------------------------------

  // The decoded word is registered before the add. Three older accesses write
  // after this read was started: the one entering the write stage, the one
  // writing now and the one that wrote in the last tick. The forwarding is
  // decided here, one tick before it is used.
  always @(posedge clk) begin
    if (r2_valid_reg) begin
      c_addr_reg         <= r2_addr_reg;
      c_amount_reg       <= r2_amount_reg;
      c_clear_reg        <= r2_clear_reg;
      c_fate_reg         <= r2_fate_reg;
      c_scrub_reg        <= r2_scrub_reg;
      c_data_reg         <= rsp_uncorrectable ? {CNT_W{1'b0}} : rsp_data;
      c_from_write_reg   <= c_valid_reg && (c_addr_reg == r2_addr_reg);
      c_from_written_reg <= w_valid_reg && (w_addr_reg == r2_addr_reg);
      c_from_older_reg   <= written_valid_reg && (written_addr_reg == r2_addr_reg);
    end
  end

  wire c_corrected;
  wire c_uncorrectable;

  // The flags are counted in MEM_ERRk, so they live in triplicated registers
  /* verilator lint_off PINCONNECTEMPTY */
  brn_tmr_reg #(
      .WIDTH(2)
  ) u_c_flags (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (r2_valid_reg),
      .wdata   ({rsp_corrected, rsp_uncorrectable}),
      .q       ({c_corrected, c_uncorrectable}),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---- Compute stage ---------------------------------------------------------

  wire forwarded = c_from_write_reg || c_from_written_reg || c_from_older_reg;
  wire word_lost = !forwarded && c_uncorrectable;

  // An uncorrectable word was registered as 0, so it restarts from the increment
  wire [CNT_W-1:0] base_value = c_from_write_reg ? w_data_reg :
                                c_from_written_reg ? written_data_reg :
                                c_from_older_reg ? older_data_reg : c_data_reg;
  wire [CNT_W-1:0] new_value = c_clear_reg ? {CNT_W{1'b0}} : base_value + c_amount_reg;

  always @(posedge clk) begin
    if (c_valid_reg) begin
      w_addr_reg  <= c_addr_reg;
      w_data_reg  <= new_value;
      w_clear_reg <= c_clear_reg;
      w_fate_reg  <= c_fate_reg;
    end
  end

  // A fate is added to the retired count of its half in its write tick. The
  // amount is registered per half so the add does not wait on the address.
  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_retire
      always @(posedge clk) begin
        if (!rst_n) retire_add_reg[parity] <= {CNT_W{1'b0}};
        else if (c_valid_reg && c_fate_reg && (c_addr_reg[ADDR_W-1] == parity))
          retire_add_reg[parity] <= c_amount_reg;
        else retire_add_reg[parity] <= {CNT_W{1'b0}};
      end
    end
  endgenerate

  assign retire_add = {retire_add_reg[1], retire_add_reg[0]};

  // ---- Write stage -----------------------------------------------------------

  // The last two written words are kept for forwarding; their valid bits are
  // the write-stage valid delayed, so they shift every tick.
  always @(posedge clk) begin
    written_addr_reg <= w_addr_reg;
    written_data_reg <= w_data_reg;
    older_data_reg   <= written_data_reg;
  end

  assign clear_last_retired = w_valid_reg && w_clear_reg &&
      (w_addr_reg[`BRN_COUNTER_IDX_W-1:0] == LAST_COUNTER);

  assign inflight_fate[0]   = (r1_valid_reg && r1_fate_reg && !r1_addr_reg[ADDR_W-1]) ||
      (r2_valid_reg && r2_fate_reg && !r2_addr_reg[ADDR_W-1]) ||
      (c_valid_reg && c_fate_reg && !c_addr_reg[ADDR_W-1]) ||
      (w_valid_reg && w_fate_reg && !w_addr_reg[ADDR_W-1]);
  assign inflight_fate[1]   = (r1_valid_reg && r1_fate_reg && r1_addr_reg[ADDR_W-1]) ||
      (r2_valid_reg && r2_fate_reg && r2_addr_reg[ADDR_W-1]) ||
      (c_valid_reg && c_fate_reg && c_addr_reg[ADDR_W-1]) ||
      (w_valid_reg && w_fate_reg && w_addr_reg[ADDR_W-1]);

  // ---- Error reports ---------------------------------------------------------

  assign ue_valid = c_valid_reg && word_lost;
  assign ue_addr = c_addr_reg;

  // The scrub reports its own findings, so only functional accesses count here
  assign fn_corrected = c_valid_reg && !c_scrub_reg && !forwarded && c_corrected;
  assign fn_uncorrectable = c_valid_reg && !c_scrub_reg && word_lost;

  // A scrub read of a word that an older access rewrites returned a stale word. The
  // older access reports what its own read found, so the scrub reports nothing.
  wire r2_overtaken = (c_valid_reg && (c_addr_reg == r2_addr_reg)) ||
      (w_valid_reg && (w_addr_reg == r2_addr_reg)) ||
      (written_valid_reg && (written_addr_reg == r2_addr_reg));

  assign scrub_rsp_valid = r2_valid_reg && r2_scrub_reg;
  assign scrub_rsp_addr = r2_addr_reg;
  assign scrub_rsp_corrected = r2_valid_reg && r2_scrub_reg && !r2_overtaken && rsp_corrected;
  assign scrub_rsp_uncorrectable = r2_valid_reg && r2_scrub_reg && !r2_overtaken && rsp_uncorrectable;

  // ---- Invalid-counter maps --------------------------------------------------

  // A half's map is cleared when the half starts a period. The readout copies
  // each counter's bit into the report as the counter is read.
  reg  [             DEPTH-1:0] invalid_map_reg;
  reg  [             DEPTH-1:0] invalid_map_next;
  reg  [ `BRN_NUM_COUNTERS-1:0] report_reg;
  reg  [ `BRN_NUM_COUNTERS-1:0] report_next;

  wire [`BRN_COUNTER_IDX_W-1:0] c_counter = c_addr_reg[`BRN_COUNTER_IDX_W-1:0];
  wire                          c_invalid = word_lost || invalid_map_reg[c_addr_reg];

  always @* begin
    invalid_map_next = invalid_map_reg;
    if (map_clear_valid) begin
      if (map_clear_parity) invalid_map_next[DEPTH-1:`BRN_NUM_COUNTERS] = {`BRN_NUM_COUNTERS{1'b0}};
      else invalid_map_next[`BRN_NUM_COUNTERS-1:0] = {`BRN_NUM_COUNTERS{1'b0}};
    end
    if (ue_valid) invalid_map_next[c_addr_reg] = 1'b1;
  end

  always @* begin
    report_next = report_reg;
    if (readout_start) report_next = {`BRN_NUM_COUNTERS{1'b0}};
    else if (c_valid_reg && c_clear_reg) report_next[c_counter] = c_invalid;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      invalid_map_reg <= {DEPTH{1'b0}};
      report_reg      <= {`BRN_NUM_COUNTERS{1'b0}};
    end else begin
      invalid_map_reg <= invalid_map_next;
      report_reg      <= report_next;
    end
  end

  // ---- Readout buffer --------------------------------------------------------

  // Readouts are issued only against free buffer entries, so a cleared value
  // always has a place to wait for the telemetry unit.
  wire [OUT_COUNT_W-1:0] out_count;
  // A free entry is guaranteed by the readout credit, the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_COUNT_W-1:0] in_flight = {2'b00, r1_valid_reg && r1_clear_reg} +
      {2'b00, r2_valid_reg && r2_clear_reg} + {2'b00, c_valid_reg && c_clear_reg};
  wire [OUT_COUNT_W-1:0] out_reserved = out_count + in_flight;

  assign readout_credit = (out_reserved < OUT_DEPTH_COUNT);

  brn_fifo #(
      .WIDTH  (CNT_W + 1),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_readout_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(c_valid_reg && c_clear_reg),
      .s_ready(out_push_ready),
      .s_data ({c_counter == LAST_COUNTER, base_value}),
      .m_valid(m_cnt_valid),
      .m_ready(m_cnt_ready),
      .m_data ({m_cnt_last, m_cnt_data}),
      .count  (out_count)
  );

  assign m_cnt_invalid = report_reg;

  assign busy = r1_valid_reg || r2_valid_reg || c_valid_reg || w_valid_reg || m_cnt_valid;

endmodule
