// ============================================================================
// bnn_formal.sv : proof harness, every classifier arrival ends in one fate
// ============================================================================

`include "brn_defs.vh"

module bnn_formal (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_feat_valid,
    input logic [ `BRN_FEAT_LINK_W-1:0] s_feat_data,
    input logic [                  1:0] s_feat_table_ue,
    input logic                         m_fate_ready,
    input logic                         m_cls_ready,
    input logic                         cfg_wr_valid,
    input logic                         cfg_wr_bank,
    input logic [ `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input logic [  `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input logic [  `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    input logic [                  1:0] bank_usable,
    input logic                         reload_req_ready,
    input logic                         reload_done_valid,
    input logic                         reload_done_ok,
    input logic                         m_log_ready,
    input logic [                  1:0] param_ue,
    input logic [                  2:0] scrub_valid,
    input logic [`BRN_SCRUB_ADDR_W-1:0] scrub_addr,
    input logic                         hk_snapshot_pulse,
    input logic                         anom_start_ready,
    input logic                         anom_result_valid,
    input logic [`BRN_ANOM_RESULT_W-1:0] anom_result_data,
    input logic                         anom_ue_valid,
    input logic                         anom_ue_from_pass,
    input logic                         anom_ue_bank,
    input logic [                  5:0] anom_ue_row,
    input logic                         anom_recover_pulse
);

  localparam int FATE_W = `BRN_BNN_FATE_W;
  localparam int COUNTER_W = 6;
  localparam int QUEUE_DEPTH = 16;
  localparam int FIFO_DEPTH = 4;

  // ---- Unit ------------------------------------------------------------------

  logic                   s_feat_ready;
  logic                   m_fate_valid;
  logic [     FATE_W-1:0] m_fate_data;
  logic                   busy;
  logic                   classifier_paused;

  brn_bnn u_bnn (
      .clk_free               (clk),
      .rst_n                  (rst_n),
      .gate_request           (1'b1),
      .init_done              (),
      .busy                   (busy),
      .s_feat_valid           (s_feat_valid),
      .s_feat_ready           (s_feat_ready),
      .s_feat_data            (s_feat_data),
      .s_feat_table_ue        (s_feat_table_ue),
      .m_fate_valid           (m_fate_valid),
      .m_fate_ready           (m_fate_ready),
      .m_fate_data            (m_fate_data),
      .m_cls_valid            (),
      .m_cls_ready            (m_cls_ready),
      .m_cls_data             (),
      .m_anom_start_valid     (),
      .m_anom_start_ready     (anom_start_ready),
      .m_anom_start_data      (),
      .s_anom_result_valid    (anom_result_valid),
      .s_anom_result_ready    (),
      .s_anom_result_data     (anom_result_data),
      .anom_cancel_valid      (),
      .anom_cancel_pass       (),
      .anom_ue_valid          (anom_ue_valid),
      .anom_ue_from_pass      (anom_ue_from_pass),
      .anom_ue_bank           (anom_ue_bank),
      .anom_ue_row            (anom_ue_row),
      .anom_recover_pulse     (anom_recover_pulse),
      .cfg_wr_valid           (cfg_wr_valid),
      .cfg_wr_ready           (),
      .cfg_wr_bank            (cfg_wr_bank),
      .cfg_wr_table           (cfg_wr_table),
      .cfg_wr_addr            (cfg_wr_addr),
      .cfg_wr_data            (cfg_wr_data),
      .bank_usable            (bank_usable),
      .reload_req_valid       (),
      .reload_req_ready       (reload_req_ready),
      .reload_req_bank        (),
      .reload_req_region      (),
      .reload_done_valid      (reload_done_valid),
      .reload_done_ok         (reload_done_ok),
      .classifier_paused      (classifier_paused),
      .m_log_valid            (),
      .m_log_ready            (m_log_ready),
      .m_log_data             (),
      .log_drop_pulse         (),
      .weight_ue_pulse        (),
      .network_select         (),
      .queue_select           (),
      .param_ue               (param_ue),
      .s_scrub_valid          (scrub_valid),
      .s_scrub_ready          (),
      .s_scrub_addr           (scrub_addr),
      .scrub_rsp_valid        (),
      .scrub_rsp_corrected    (),
      .scrub_rsp_uncorrectable(),
      .fn_corrected           (),
      .fn_uncorrectable       (),
      .hk_snapshot_pulse      (hk_snapshot_pulse),
      .queue_high_water       ()
  );

  // ---- Reset in the first cycle ----------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ---- Arrivals less fates ---------------------------------------------------

  wire arrived = s_feat_valid && s_feat_ready;
  wire ended = m_fate_valid && m_fate_ready;

  logic signed [7:0] open_count;

  always_ff @(posedge clk) begin
    if (!rst_n) open_count <= '0;
    else open_count <= open_count + 8'(arrived) - 8'(ended);
  end

  function automatic logic legal(input logic [COUNTER_W-1:0] counter);
    return counter < `BRN_CNT_VETO || counter == `BRN_CNT_AMBIGUOUS ||
        counter == `BRN_CNT_DEADTIME || counter == `BRN_CNT_RELOAD;
  endfunction

  // The anomalous bit goes only with a class or AMBIGUOUS fate
  function automatic logic legal_fate(input logic [FATE_W-1:0] fate);
    return legal(fate[COUNTER_W-1:0]) && (!fate[`BRN_FATE_ANOMALOUS] ||
        fate[COUNTER_W-1:0] < `BRN_CNT_VETO || fate[COUNTER_W-1:0] == `BRN_CNT_AMBIGUOUS);
  endfunction

  // Every fate is a class, ambiguous, dead time or reload pause, with the anomalous bit
  // only on the first two. No fate is given twice or without an arrival, and none is
  // missing once the unit is idle.
  always_comb begin
    if (started && rst_n) begin
      if (ended) assert (legal_fate(m_fate_data));
      assert (open_count >= 0);
      if (!busy) assert (open_count == 0);
    end
  end


  // An arrival finds two events queued. The cover run fixes the record, table writes
  // and scrub requests, which keeps the unrolled model small and loses no witness.
  always_comb begin
    if (started && rst_n) cover (arrived && u_bnn.u_queue.count_reg == 5'd2);
  end

`ifdef COVER_RUN
  always_comb begin
    assume (s_feat_data[`BRN_FEAT_LINK_W-1:`BRN_TAG_W] == '0);
    assume (!cfg_wr_valid && scrub_valid == 3'b000);
  end
`endif

  // ---- Induction helpers -----------------------------------------------------

  // An event is held in the queue, in the fetch stage, in its pass, waiting for its
  // argmax, in the result register or in the fate FIFO.
  wire [4:0] queue_count = u_bnn.u_queue.count_reg;
  wire [3:0] queue_write = u_bnn.u_queue.write_ptr_reg;
  wire [3:0] queue_read = u_bnn.u_queue.read_ptr_reg;
  wire fetch_holds = u_bnn.u_seq.fetch_state_reg != 2'd0;
  wire [1:0] seq_state = u_bnn.u_seq.seq_state_reg;
  wire pass_holds = seq_state == 2'd1 || seq_state == 2'd2;
  wire finish_holds = u_bnn.u_seq.finish_valid_reg;
  wire result_holds = u_bnn.u_result.result_fate_pending_reg;
  wire [2:0] fifo_count = u_bnn.u_result.u_fate_fifo.count_reg;
  wire [1:0] fifo_write = u_bnn.u_result.u_fate_fifo.wr_ptr_reg;
  wire [1:0] fifo_read = u_bnn.u_result.u_fate_fifo.rd_ptr_reg;
  wire fifo_not_full = u_bnn.u_result.u_fate_fifo.not_full_reg;

  wire signed [7:0] held = 8'(queue_count) + 8'(fetch_holds) + 8'(pass_holds) + 8'(finish_holds) +
      8'(result_holds) + 8'(fifo_count);

  always_comb begin
    if (started && rst_n) begin
      assert (open_count == held);
      assert (seq_state <= 2'd2);
      assert (queue_count <= 5'(QUEUE_DEPTH));
      assert (queue_write == queue_read + queue_count[3:0]);
      assert (fifo_count <= 3'(FIFO_DEPTH));
      assert (fifo_write == fifo_read + fifo_count[1:0]);
      if (fifo_not_full) assert (fifo_count != 3'(FIFO_DEPTH));
      if (result_holds) assert (legal_fate(u_bnn.u_result.result_fate_reg));
    end
  end

  // ---- Fetch reads -----------------------------------------------------------

  // The queue and the classifier table answer two ticks after a read, so a read state
  // is in its first or second tick with its read in the matching memory stage, and its
  // time-out never fires. Initialization ends before the first arrival.
  localparam logic [1:0] FETCH_EMPTY = 2'd0;
  localparam logic [1:0] FETCH_QUEUE = 2'd1;
  localparam logic [1:0] FETCH_TABLE = 2'd2;

  wire [1:0] fetch_state = u_bnn.u_seq.fetch_state_reg;
  wire [1:0] fetch_wait = u_bnn.u_seq.fetch_wait_reg;
  wire queue_stage1 = u_bnn.u_queue.u_features.a_stage1_reg;
  wire queue_stage2 = u_bnn.u_queue.u_features.a_stage2_reg;
  wire table_stage1 = u_bnn.u_tables.u_classifier.g_mem[0].u_ram.a_stage1_reg;
  wire table_stage2 = u_bnn.u_tables.u_classifier.g_mem[0].u_ram.a_stage2_reg;
  wire fetch_reading = fetch_state == FETCH_QUEUE || fetch_state == FETCH_TABLE;

  always_comb begin
    if (started && rst_n) begin
      assert (fetch_wait <= 2'd1);
      if (!fetch_reading) assert (fetch_wait == 2'd0);
      assert (queue_stage1 == (fetch_state == FETCH_QUEUE && fetch_wait == 2'd0));
      assert (queue_stage2 == (fetch_state == FETCH_QUEUE && fetch_wait == 2'd1));
      assert (table_stage1 == (fetch_state == FETCH_TABLE && fetch_wait == 2'd0));
      assert (table_stage2 == (fetch_state == FETCH_TABLE && fetch_wait == 2'd1));
      if (queue_count != 5'd0 || fetch_state != FETCH_EMPTY) assert (u_bnn.init_done);
    end
  end

  // Fates waiting in the FIFO name a counter of the classifier
  for (genvar index = 0; index < FIFO_DEPTH; index++) begin : g_fifo
    wire [1:0] age = 2'(index) - fifo_read;
    wire [FATE_W-1:0] fate = u_bnn.u_result.u_fate_fifo.slot_reg[index];

    always_comb begin
      if (started && rst_n && 3'(age) < fifo_count) assert (legal_fate(fate));
    end
  end

endmodule
