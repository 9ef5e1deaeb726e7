// ============================================================================
// brn_scrub.v : background scrub of every SECDED memory
// ============================================================================

`include "brn_defs.vh"

module brn_scrub #(
    parameter [`BRN_NUM_MEM_KINDS-1:0] CLIENT_EN = {`BRN_NUM_MEM_KINDS{1'b1}}
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire                                           init_done,
    input  wire [                `BRN_SCRUB_PERIOD_W-1:0] scrub_period,
    output wire [                 `BRN_NUM_MEM_KINDS-1:0] scrub_req_valid,
    input  wire [                 `BRN_NUM_MEM_KINDS-1:0] scrub_req_ready,
    output wire [                  `BRN_SCRUB_ADDR_W-1:0] scrub_req_addr,
    output wire [                 `BRN_NUM_MEM_KINDS-1:0] scrub_req_pending,
    input  wire [                 `BRN_NUM_MEM_KINDS-1:0] scrub_rsp_valid,
    input  wire [                 `BRN_NUM_MEM_KINDS-1:0] scrub_rsp_corrected,
    input  wire [                 `BRN_NUM_MEM_KINDS-1:0] scrub_rsp_uncorrectable,
    input  wire [`BRN_ERR_COUNT_W*`BRN_NUM_MEM_KINDS-1:0] mem_fn_corrected,
    input  wire [`BRN_ERR_COUNT_W*`BRN_NUM_MEM_KINDS-1:0] mem_fn_uncorrectable,
    output wire [                                   31:0] scrub_status,
    output wire [              32*`BRN_NUM_MEM_KINDS-1:0] mem_err_counts,
    output wire [                                   31:0] scrub_pass_ticks,
    output wire [                                   31:0] scrub_passes,
    output wire                                           scrub_slow_pulse,
    output wire                                           scrub_pass_pulse,
    output wire                                           m_log_valid,
    input  wire                                           m_log_ready,
    output wire [                   `BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                                           log_drop_pulse
);

  localparam KIND_W = `BRN_MEM_KIND_W;
  localparam ADDR_W = `BRN_SCRUB_ADDR_W;
  localparam ARG_W = `BRN_LOG_ARG_W;
  localparam ENTRY_W = `BRN_LOG_W_ENTRY;

  // ---- Pass sequencer ------------------------------------------------------

  wire              result_valid;
  wire [KIND_W-1:0] result_kind;
  wire [ADDR_W-1:0] result_addr;
  wire              result_uncorrectable;
  wire              slow_end_valid;
  wire [ ARG_W-1:0] slow_end_arg;
  wire              gave_up;
  wire              recovered;

  brn_scrub_seq #(
      .CLIENT_EN(CLIENT_EN)
  ) u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .scrub_period           (scrub_period),
      .scrub_req_valid        (scrub_req_valid),
      .scrub_req_ready        (scrub_req_ready),
      .scrub_req_addr         (scrub_req_addr),
      .scrub_req_pending      (scrub_req_pending),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .scrub_pass_pulse       (scrub_pass_pulse),
      .scrub_slow_pulse       (scrub_slow_pulse),
      .pass_ticks             (scrub_pass_ticks),
      .passes                 (scrub_passes),
      .result_valid           (result_valid),
      .result_kind            (result_kind),
      .result_addr            (result_addr),
      .result_uncorrectable   (result_uncorrectable),
      .slow_end_valid         (slow_end_valid),
      .slow_end_arg           (slow_end_arg),
      .gave_up                (gave_up),
      .recovered              (recovered)
  );

  // ---- Error counts --------------------------------------------------------

  brn_scrub_count u_count (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .scrub_rsp_valid        (scrub_rsp_valid),
      .scrub_rsp_corrected    (scrub_rsp_corrected),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable),
      .mem_fn_corrected       (mem_fn_corrected),
      .mem_fn_uncorrectable   (mem_fn_uncorrectable),
      .scrub_status           (scrub_status),
      .mem_err_counts         (mem_err_counts)
  );

  // ---- Event log -----------------------------------------------------------

  reg log_valid_reg;
  reg log_valid_next;
  reg [ENTRY_W-1:0] log_data_reg;
  reg [ENTRY_W-1:0] log_data_next;
  reg slow_pending_reg;
  reg slow_pending_next;
  reg [ARG_W-1:0] slow_arg_reg;
  reg [ARG_W-1:0] slow_arg_next;
  reg drop_reg;
  reg drop_next;
  reg [1:0] recover_pending_reg;
  reg [1:0] recover_pending_next;

  wire [ENTRY_W-1:0] result_entry = {
    result_uncorrectable ? `BRN_EV_SCRUB_UE : `BRN_EV_SCRUB_CE,
    {(ARG_W - ADDR_W - KIND_W) {1'b0}},
    result_addr,
    result_kind
  };
  wire log_free = !log_valid_reg || m_log_ready;

  // Recovery argument: unit code, bit 8 a response given up, bit 9 an illegal kind or word
  localparam [7:0] UNIT_CODE = `BRN_LOG_SRC_SCRUB;
  wire [ENTRY_W-1:0] recover_entry = {
    `BRN_EV_FSM_RECOVER, {(ARG_W - 10) {1'b0}}, recover_pending_reg, UNIT_CODE
  };

  // Slow-pass and recovery entries wait for a free slot, a word entry that finds none is dropped
  always @* begin
    log_valid_next       = log_valid_reg && !m_log_ready;
    log_data_next        = log_data_reg;
    slow_pending_next    = slow_pending_reg;
    slow_arg_next        = slow_arg_reg;
    recover_pending_next = recover_pending_reg;
    drop_next            = 1'b0;

    if (result_valid) begin
      if (log_free) begin
        log_valid_next = 1'b1;
        log_data_next  = result_entry;
      end else begin
        drop_next = 1'b1;
      end
    end else if (slow_pending_reg && log_free) begin
      log_valid_next    = 1'b1;
      log_data_next     = {`BRN_EV_SCRUB_SLOW, slow_arg_reg};
      slow_pending_next = 1'b0;
    end else if (recover_pending_reg != 2'b00 && log_free) begin
      log_valid_next       = 1'b1;
      log_data_next        = recover_entry;
      recover_pending_next = 2'b00;
    end

    recover_pending_next = recover_pending_next | {recovered, gave_up};

    if (slow_end_valid) begin
      slow_pending_next = 1'b1;
      slow_arg_next     = slow_end_arg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg       <= 1'b0;
      log_data_reg        <= {ENTRY_W{1'b0}};
      slow_pending_reg    <= 1'b0;
      slow_arg_reg        <= {ARG_W{1'b0}};
      drop_reg            <= 1'b0;
      recover_pending_reg <= 2'b00;
    end else begin
      log_valid_reg       <= log_valid_next;
      log_data_reg        <= log_data_next;
      slow_pending_reg    <= slow_pending_next;
      slow_arg_reg        <= slow_arg_next;
      drop_reg            <= drop_next;
      recover_pending_reg <= recover_pending_next;
    end
  end

  assign m_log_valid    = log_valid_reg;
  assign m_log_data     = log_data_reg;
  assign log_drop_pulse = drop_reg;

endmodule
