// ============================================================================
// hist_formal.sv : proof harness, every fate counted once in its half
// ============================================================================

`include "brn_defs.vh"

module hist_formal (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         boundary_pulse,
    input logic                         cur_parity,
    input logic [   `BRN_NUM_LANES-1:0] trig_valid,
    input logic [      `BRN_LANE_W-1:0] trig_slot,
    input logic [       `BRN_TAG_W-1:0] trig_tag,
    input logic                         created_valid,
    input logic                         created_parity,
    input logic                         created_deadtime,
    input logic [                  1:0] holds_parity,
    input logic                         raw_cnt_valid,
    input logic                         raw_cnt_parity,
    input logic                         raw_cnt_sent,
    input logic [                  1:0] raw_holds_parity,
    input logic                         s_coinc_fate_valid,
    input logic [      `BRN_FATE_W-1:0] s_coinc_fate_data,
    input logic                         s_bnn_fate_valid,
    input logic [  `BRN_BNN_FATE_W-1:0] s_bnn_fate_data,
    input logic                         classifier_paused,
    input logic                         m_half_ready,
    input logic                         m_cnt_ready,
    input logic                         scrub_valid,
    input logic [`BRN_SCRUB_ADDR_W-1:0] scrub_addr,
    input logic                         m_log_ready
);

  localparam int FATE_W = `BRN_FATE_W;
  localparam int CNT_W = `BRN_COUNTER_W;

  // ---- Unit ------------------------------------------------------------------

  logic       s_coinc_fate_ready;
  logic       s_bnn_fate_ready;
  logic [1:0] half_free;
  logic       half_closed_valid;
  logic       half_closed_parity;
  logic       m_half_flush;

  brn_hist u_hist (
      .clk_free               (clk),
      .rst_n                  (rst_n),
      .gate_request           (1'b1),
      .init_done              (),
      .busy                   (),
      .boundary_pulse         (boundary_pulse),
      .cur_parity             (cur_parity),
      .trig_valid             (trig_valid),
      .trig_slot              (trig_slot),
      .trig_tag               (trig_tag),
      .created_valid          (created_valid),
      .created_parity         (created_parity),
      .created_deadtime       (created_deadtime),
      .holds_parity           (holds_parity),
      .raw_cnt_valid          (raw_cnt_valid),
      .raw_cnt_parity         (raw_cnt_parity),
      .raw_cnt_sent           (raw_cnt_sent),
      .raw_holds_parity       (raw_holds_parity),
      .s_coinc_fate_valid     (s_coinc_fate_valid),
      .s_coinc_fate_ready     (s_coinc_fate_ready),
      .s_coinc_fate_data      (s_coinc_fate_data),
      .s_bnn_fate_valid       (s_bnn_fate_valid),
      .s_bnn_fate_ready       (s_bnn_fate_ready),
      .s_bnn_fate_data        (s_bnn_fate_data),
      .classifier_paused      (classifier_paused),
      .half_free              (half_free),
      .half_closed_valid      (half_closed_valid),
      .half_closed_parity     (half_closed_parity),
      .m_half_valid           (),
      .m_half_ready           (m_half_ready),
      .m_half_parity          (),
      .m_half_flush           (m_half_flush),
      .m_cnt_valid            (),
      .m_cnt_ready            (m_cnt_ready),
      .m_cnt_data             (),
      .m_cnt_last             (),
      .m_cnt_invalid          (),
      .s_scrub_valid          (scrub_valid),
      .s_scrub_ready          (),
      .s_scrub_addr           (scrub_addr),
      .scrub_rsp_valid        (),
      .scrub_rsp_addr         (),
      .scrub_rsp_corrected    (),
      .scrub_rsp_uncorrectable(),
      .fn_corrected           (),
      .fn_uncorrectable       (),
      .m_log_valid            (),
      .m_log_ready            (m_log_ready),
      .m_log_data             (),
      .log_drop_pulse         (),
      .sram_select            ()
  );

  // ---- Reset in the first cycle ----------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ---- Period scheduler and upstream units -----------------------------------

  // The parity in force changes only in a boundary tick, and a boundary starts a
  // period only in a half that was free in its decision tick.
  logic last_parity_reg;
  logic [1:0] last_free_reg;

  always_ff @(posedge clk) last_parity_reg <= cur_parity;
  always_ff @(posedge clk) last_free_reg <= half_free;

  always_comb begin
    if (started && rst_n) begin
      if (!boundary_pulse) begin
        assume (cur_parity == last_parity_reg);
      end else begin
        assume (cur_parity != last_parity_reg && last_free_reg[cur_parity]);
      end
    end
  end

  // Once a half has closed by the close rule, nothing of its parity arrives until a
  // boundary starts a new period in it.
  logic [1:0] closed_clean_reg;

  for (genvar parity = 0; parity < 2; parity++) begin : g_upstream
    always_ff @(posedge clk) begin
      if (!rst_n) closed_clean_reg[parity] <= 1'b0;
      else if (boundary_pulse && cur_parity == parity) closed_clean_reg[parity] <= 1'b0;
      else if (half_closed_valid && half_closed_parity == parity && !m_half_flush)
        closed_clean_reg[parity] <= 1'b1;
    end

    // The close rule is met in the tick before the closed pulse, so the pulse tick
    // counts as closed too.
    wire closed_clean = closed_clean_reg[parity] ||
        (half_closed_valid && half_closed_parity == parity && !m_half_flush);

    always_comb begin
      if (started && rst_n && closed_clean) begin
        assume (!(s_coinc_fate_valid && s_coinc_fate_data[FATE_W-1] == parity));
        assume (!(s_bnn_fate_valid && s_bnn_fate_data[FATE_W-1] == parity));
        assume (!(created_valid && created_parity == parity));
        assume (!(|trig_valid && trig_tag[`BRN_TAG_PARITY] == parity));
        assume (!(raw_cnt_valid && raw_cnt_parity == parity));
      end
    end
  end

  // ---- Link fates ------------------------------------------------------------

  // Each fate taken from a link leaves its register exactly once: as an access to
  // the counter it names in its own half, or dropped while its half counts nothing
  // after a close by the time-out. A flagged classifier fate leaves with a second
  // access, to ANOMALOUS of its half, which is never dropped.
  wire [1:0] counting = u_hist.counting;
  wire [4:0] grant = u_hist.grant;
  wire issue_ok = u_hist.issue_ok;
  wire [6:0] issue_addr = u_hist.issue_addr;
  wire [CNT_W-1:0] issue_amount = u_hist.issue_amount;
  wire issue_clear = u_hist.issue_clear;

  wire [3:0] close_state = u_hist.u_close.state;
  wire close_parity = u_hist.u_close.close_parity;

  logic [1:0] taken_reg;
  logic [1:0] second_reg;
  logic [FATE_W:0] taken_fate_reg[2];

  wire [1:0] link_valid = {s_bnn_fate_valid, s_coinc_fate_valid};
  wire [1:0] link_ready = {s_bnn_fate_ready, s_coinc_fate_ready};
  wire [FATE_W:0] link_fate[2];
  assign link_fate[0] = {1'b0, s_coinc_fate_data};
  assign link_fate[1] = s_bnn_fate_data;

  for (genvar link = 0; link < 2; link++) begin : g_link
    wire taken = link_valid[link] && link_ready[link];
    wire issued = grant[2+link] && issue_ok;
    wire parity = taken_fate_reg[link][FATE_W-1];
    wire [5:0] counter = taken_fate_reg[link][5:0];
    wire flagged = taken_fate_reg[link][FATE_W] && (counter < 6'd32 || counter == `BRN_CNT_AMBIGUOUS);
    wire dropped = taken_reg[link] && !counting[parity] && !second_reg[link];
    wire finished = issued && (second_reg[link] || !flagged);
    wire [6:0] target = second_reg[link] ? {parity, `BRN_CNT_ANOMALOUS} : taken_fate_reg[link][FATE_W-1:0];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        taken_reg[link]  <= 1'b0;
        second_reg[link] <= 1'b0;
      end else if (taken) begin
        taken_reg[link]  <= 1'b1;
        second_reg[link] <= 1'b0;
      end else if (finished || dropped) begin
        taken_reg[link]  <= 1'b0;
        second_reg[link] <= 1'b0;
      end else if (issued) begin
        second_reg[link] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (taken) taken_fate_reg[link] <= link_fate[link];
    end

`ifdef LINK_PROOF
    always_comb begin
      if (started && rst_n) begin
        if (taken) assert (!taken_reg[link]);
        if (issued) begin
          assert (taken_reg[link] && !dropped);
          assert (issue_addr == target && issue_amount == CNT_W'(1) && !issue_clear);
        end
        if (dropped) assert (!closed_clean_reg[parity] && !issued);
      end
    end

    // Helpers: the fate register holds the taken fate, and none of a half closed by
    // the close rule. Between its two accesses a flagged fate keeps its half counting,
    // or holds its flush off, and requests the port.
    always_comb begin
      if (started && rst_n) begin
        assert (taken_reg[link] == (link ? u_hist.bnn_hold_valid_reg : u_hist.coinc_hold_valid_reg));
        assert (second_reg[link] == (link ? u_hist.bnn_second_reg : 1'b0));
        if (second_reg[link]) begin
          assert (taken_reg[link] && flagged);
          assert (counting[parity] || (close_state == 4'd3 && close_parity == parity));
          // The ANOMALOUS write keeps its request up until it is granted
          assert (u_hist.request[3]);
        end
        if (taken_reg[link]) begin
          assert (taken_fate_reg[link] == (link ? {u_hist.bnn_hold_reg} : {1'b0, u_hist.coinc_hold_reg}));
          assert (!closed_clean_reg[parity]);
          if (half_closed_valid && !m_half_flush) assert (half_closed_parity != parity);
        end
      end
    end
`endif
  end

`ifdef LINK_PROOF
  // Helpers: a close by the time-out runs with its flag set, the half being closed is
  // never the active one, and the closed pulse comes as the offer starts.

  always_comb begin
    if (started && rst_n) begin
      assert (close_state <= 4'd7);
      if (close_state == 4'd3 || close_state == 4'd4) assert (u_hist.u_close.flush_flag);
      if (close_state == 4'd1 || close_state == 4'd2) assert (!u_hist.u_close.flush_flag);
      if (close_state != 4'd0 && u_hist.u_close.active_valid)
        assert (u_hist.u_close.active_parity != close_parity);
      if (u_hist.u_close.closed_pulse_reg) assert (close_state == 4'd5);
    end
  end
`endif

  // ---- Watched counter -------------------------------------------------------

  // The counter at watch_addr holds the sum of the amounts issued to it since its last
  // read-and-clear, and that read returns the sum. The pipeline is folded from the
  // write stage back to the newest read to give the value a new access would see.
  wire [6:0] watch = u_hist.u_pipe.u_counters.watch_addr;
  wire [CNT_W-1:0] word = u_hist.u_pipe.u_counters.word_reg;
  wire issue_fire = u_hist.issue_valid && issue_ok;

  logic [CNT_W-1:0] expected_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) expected_reg <= '0;
    else if (issue_fire && issue_addr == watch)
      expected_reg <= issue_clear ? '0 : expected_reg + issue_amount;
  end

  wire w_hit = u_hist.u_pipe.w_valid_reg && u_hist.u_pipe.w_addr_reg == watch;
  wire c_hit = u_hist.u_pipe.c_valid_reg && u_hist.u_pipe.c_addr_reg == watch;
  wire r2_hit = u_hist.u_pipe.r2_valid_reg && u_hist.u_pipe.r2_addr_reg == watch;
  wire r1_hit = u_hist.u_pipe.r1_valid_reg && u_hist.u_pipe.r1_addr_reg == watch;

  wire [CNT_W-1:0] value_w = w_hit ? u_hist.u_pipe.w_data_reg : word;
  wire [CNT_W-1:0] value_c = !c_hit ? value_w :
      u_hist.u_pipe.c_clear_reg ? '0 : value_w + u_hist.u_pipe.c_amount_reg;
  wire [CNT_W-1:0] value_r2 = !r2_hit ? value_c :
      u_hist.u_pipe.r2_clear_reg ? '0 : value_c + u_hist.u_pipe.r2_amount_reg;
  wire [CNT_W-1:0] value_r1 = !r1_hit ? value_r2 :
      u_hist.u_pipe.r1_clear_reg ? '0 : value_r2 + u_hist.u_pipe.r1_amount_reg;

`ifdef COUNTER_PROOF
  always_comb begin
    if (started && rst_n && u_hist.init_done) begin
      assert (expected_reg == value_r1);
      if (c_hit) assert (u_hist.u_pipe.base_value == value_w);
    end
  end

  // Helper: nothing is issued during the zero init, which clears the watched word
  wire [6:0] init_addr = u_hist.u_pipe.u_counters.init_addr_reg;

  always_comb begin
    if (started && rst_n && !u_hist.init_done) begin
      assert (expected_reg == '0);
      assert (!w_hit && !c_hit && !r2_hit && !r1_hit);
      if (init_addr > watch) assert (word == '0);
    end
  end
`endif

endmodule
