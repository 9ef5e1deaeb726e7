// ============================================================================
// anom_formal.sv : proof harness, anomaly link between classifier and unit
// ============================================================================

`include "brn_defs.vh"

module anom_formal (
    input logic clk,
    input logic rst_n
);

  localparam int PASS_W = `BRN_ANOM_PASS_W;
  localparam int PASSES = 1 << PASS_W;
  localparam int PASS_BASE = 2 * `BRN_FEATURE_W + 1;
  localparam int AGE_W = 8;
  localparam logic [AGE_W-1:0] LAST_AGE = AGE_W'(`BRN_ANOM_HOLD_TICKS - 1);
  localparam int META_W = `BRN_NUM_CHANNELS + 2 + `BRN_RAW_W + `BRN_TAG_W;

  // ---- Classifier inputs -------------------------------------------------------

  // Left undriven, so the proof script makes them free
  logic                          queue_empty;
  logic                          queue_rsp_valid;
  logic [    `BRN_FEATURE_W-1:0] queue_rsp_features;
  logic [            META_W-1:0] queue_rsp_meta;
  logic                          queue_rsp_features_ue;
  logic                          queue_rsp_meta_ue;
  logic [                   3:0] queue_rsp_entry;
  logic [                   1:0] queue_rsp_bank_parity;
  logic                          class_rsp_valid;
  logic [                  15:0] class_rsp_margin;
  logic                          class_rsp_enable;
  logic                          class_rsp_anom_enable;
  logic [`BRN_ANOM_THRESH_W-1:0] class_rsp_anom_thresh;
  logic                          class_rsp_ue;
  logic [                   1:0] bank_start_ok;
  logic [                   1:0] bank_paused;
  logic                          net_read_ready;
  logic                          dp_ram_stage_valid;
  logic                          dp_code_stage_valid;
  logic                          dp_ue_valid;
  logic [                   7:0] dp_ue_row;
  logic                          dp_ue_event;
  logic                          final_valid;
  logic                          final_event;
  logic [      `BRN_CLASS_W-1:0] final_class;
  logic [      `BRN_SCORE_W-1:0] final_best;
  logic [      `BRN_SCORE_W-1:0] final_second;
  logic                          done_ready;

  // ---- Anomaly unit inputs -----------------------------------------------------

  logic                          cfg_wr_valid;
  logic                          cfg_wr_bank;
  logic [  `BRN_CFG_TABLE_W-1:0] cfg_wr_table;
  logic [   `BRN_CFG_ADDR_W-1:0] cfg_wr_addr;
  logic [   `BRN_CFG_DATA_W-1:0] cfg_wr_data;
  logic                          scrub_valid;
  logic [ `BRN_SCRUB_ADDR_W-1:0] scrub_addr;

  // ---- Link --------------------------------------------------------------------

  logic                          start_valid;
  logic                          start_ready;
  logic [ `BRN_ANOM_START_W-1:0] start_data;
  logic                          result_valid;
  logic                          result_ready;
  logic [`BRN_ANOM_RESULT_W-1:0] result_data;
  logic                          cancel_valid;
  logic [            PASS_W-1:0] cancel_pass;

  /* verilator lint_off PINCONNECTEMPTY */
  brn_bnn_seq u_bnn_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .queue_empty          (queue_empty),
      .queue_pop            (),
      .queue_rsp_valid      (queue_rsp_valid),
      .queue_rsp_features   (queue_rsp_features),
      .queue_rsp_meta       (queue_rsp_meta),
      .queue_rsp_features_ue(queue_rsp_features_ue),
      .queue_rsp_meta_ue    (queue_rsp_meta_ue),
      .queue_rsp_entry      (queue_rsp_entry),
      .queue_rsp_bank_parity(queue_rsp_bank_parity),
      .class_rd_en          (),
      .class_rd_bank        (),
      .class_rsp_valid      (class_rsp_valid),
      .class_rsp_margin     (class_rsp_margin),
      .class_rsp_enable     (class_rsp_enable),
      .class_rsp_anom_enable(class_rsp_anom_enable),
      .class_rsp_anom_thresh(class_rsp_anom_thresh),
      .class_rsp_ue         (class_rsp_ue),
      .bank_start_ok        (bank_start_ok),
      .bank_paused          (bank_paused),
      .net_read_valid       (),
      .net_read_ready       (net_read_ready),
      .net_read_addr        (),
      .dp_issue             (),
      .dp_issue_row         (),
      .dp_issue_event       (),
      .dp_load_features     (),
      .dp_features          (),
      .dp_ram_stage_valid   (dp_ram_stage_valid),
      .dp_code_stage_valid  (dp_code_stage_valid),
      .dp_ue_valid          (dp_ue_valid),
      .dp_ue_row            (dp_ue_row),
      .dp_ue_event          (dp_ue_event),
      .final_valid          (final_valid),
      .final_event          (final_event),
      .final_class          (final_class),
      .final_best           (final_best),
      .final_second         (final_second),
      .final_take           (),
      .done_valid           (),
      .done_ready           (done_ready),
      .done_fate            (),
      .done_has_class       (),
      .done_class_data      (),
      .weight_ue_valid      (),
      .weight_ue_addr       (),
      .table_ue_valid       (),
      .table_ue_arg         (),
      .table_ue_config      (),
      .table_ue_bank        (),
      .queue_ue_valid       (),
      .queue_ue_entry       (),
      .recover_valid        (),
      .m_anom_start_valid   (start_valid),
      .m_anom_start_ready   (start_ready),
      .m_anom_start_data    (start_data),
      .s_anom_result_valid  (result_valid),
      .s_anom_result_ready  (result_ready),
      .s_anom_result_data   (result_data),
      .anom_cancel_valid    (cancel_valid),
      .anom_cancel_pass     (cancel_pass),
      .anom_refused_valid   (),
      .anom_missed_valid    (),
      .anom_missed_pass     (),
      .busy                 ()
  );

  brn_anom u_anom (
      .clk_free               (clk),
      .rst_n                  (rst_n),
      .gate_request           (1'b1),
      .init_done              (),
      .busy                   (),
      .s_start_valid          (start_valid),
      .s_start_ready          (start_ready),
      .s_start_data           (start_data),
      .m_result_valid         (result_valid),
      .m_result_ready         (result_ready),
      .m_result_data          (result_data),
      .cancel_valid           (cancel_valid),
      .cancel_pass            (cancel_pass),
      .ue_valid               (),
      .ue_from_pass           (),
      .ue_bank                (),
      .ue_row                 (),
      .recover_pulse          (),
      .cfg_wr_valid           (cfg_wr_valid),
      .cfg_wr_ready           (),
      .cfg_wr_bank            (cfg_wr_bank),
      .cfg_wr_table           (cfg_wr_table),
      .cfg_wr_addr            (cfg_wr_addr),
      .cfg_wr_data            (cfg_wr_data),
      .s_scrub_valid          (scrub_valid),
      .s_scrub_ready          (),
      .s_scrub_addr           (scrub_addr),
      .scrub_rsp_valid        (),
      .scrub_rsp_corrected    (),
      .scrub_rsp_uncorrectable(),
      .fn_corrected           (),
      .fn_uncorrectable       (),
      .sram_select            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---- Reset in the first cycle ------------------------------------------------

  logic started_reg = 1'b0;

  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb begin
    if (!started_reg) assume (!rst_n);
  end

  wire               check = started_reg && rst_n;

  // ---- Link events -------------------------------------------------------------

  wire               start_take = start_valid && start_ready;
  wire  [PASS_W-1:0] start_pass = start_data[PASS_BASE+:PASS_W];
  wire               result_take = result_valid && result_ready;
  wire  [PASS_W-1:0] result_pass = result_data[PASS_W-1:0];

  // A result enters the two-entry buffer
  wire               enter = u_anom.result_valid;
  wire  [PASS_W-1:0] enter_pass = u_anom.result_data[PASS_W-1:0];

  // Sequencer state and the registered cancel inside the unit
  wire  [       1:0] anom_state = u_anom.u_seq.seq_state_reg;
  wire               anom_running = anom_state == 2'd1 || anom_state == 2'd2;
  wire               kill_valid = u_anom.cancel_reg;
  wire  [PASS_W-1:0] kill_pass = u_anom.cancel_pass_reg;

  // ---- Passes outstanding --------------------------------------------------------

  // A pass is live from its start until its result is taken into the classifier's
  // result register, it is cancelled or its result has been held 256 ticks. A taken
  // result ends its pass even if the classifier drops it afterwards. Order keeps, for
  // each pass, the passes started before it, so the relation does not depend on the
  // 3-bit numbers.
  logic [PASS_W-1:0] next_pass_reg;
  logic [PASSES-1:0] live_reg;
  logic [PASSES-1:0] entered_reg;
  logic [PASSES-1:0] started_pass_reg;
  logic [PASSES-1:0] closed_reg;
  logic [PASSES-1:0] before_reg                                              [PASSES];
  logic [ AGE_W-1:0] age_reg                                                 [PASSES];
  logic              removing_reg;

  wire  [PASSES-1:0] held = live_reg & entered_reg;
  wire  [PASSES-1:0] flying = live_reg & ~entered_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_pass_reg    <= '0;
      live_reg         <= '0;
      entered_reg      <= '0;
      started_pass_reg <= '0;
      closed_reg       <= '0;
      removing_reg     <= 1'b0;
      for (int pass = 0; pass < PASSES; pass++) begin
        before_reg[pass] <= '0;
        age_reg[pass]    <= '0;
      end
    end else begin
      removing_reg <= cancel_valid && live_reg[cancel_pass] &&
          (entered_reg[cancel_pass] || (enter && enter_pass == cancel_pass));

      // Hold time and the 256-tick drop
      for (int pass = 0; pass < PASSES; pass++) begin
        if (held[pass]) age_reg[pass] <= age_reg[pass] + 1'b1;
        if (held[pass] && age_reg[pass] == LAST_AGE) live_reg[pass] <= 1'b0;
      end

      if (enter) begin
        entered_reg[enter_pass] <= 1'b1;
        age_reg[enter_pass]     <= '0;
      end

      if (result_take) begin
        live_reg[result_pass]   <= 1'b0;
        closed_reg[result_pass] <= 1'b1;
      end

      if (start_take) begin
        next_pass_reg                <= start_pass + 1'b1;
        live_reg[start_pass]         <= 1'b1;
        entered_reg[start_pass]      <= 1'b0;
        started_pass_reg[start_pass] <= 1'b1;
        closed_reg[start_pass]       <= 1'b0;
        before_reg[start_pass]       <= live_reg;
        for (int pass = 0; pass < PASSES; pass++) before_reg[pass][start_pass] <= 1'b0;
      end

      // A cancel also ends a pass started in its own tick, which the unit stops in the
      // tick after
      if (cancel_valid) begin
        live_reg[cancel_pass]   <= 1'b0;
        closed_reg[cancel_pass] <= 1'b1;
      end
    end
  end

  // A start never takes the number of a pass still outstanding
  always_comb begin
    if (check && start_take) assume (!live_reg[start_pass]);
  end

  // ---- Link properties -----------------------------------------------------------

  // Starts are numbered by the starts taken. A cancel names a started pass that was
  // neither taken nor cancelled. A result is offered only for a live pass whose result
  // has entered the buffer, and only for the oldest live pass, so no older pass is
  // skipped and no pass ends twice. Results enter in pass order, once each. While a
  // live pass holds a result, a result is offered, except in the tick after a cancel
  // that removes a held result.
  always_comb begin
    if (check) begin
      if (start_valid) assert (start_pass == next_pass_reg);
      if (cancel_valid) assert (started_pass_reg[cancel_pass] && !closed_reg[cancel_pass]);
      if (result_valid) assert (held[result_pass]);
      if (result_valid) assert ((live_reg & before_reg[result_pass]) == '0);
      if (enter) assert (flying[enter_pass]);
      if (enter) assert ((flying & before_reg[enter_pass]) == '0);
      if (held != '0 && !removing_reg) assert (result_valid);
    end
  end

  // ---- Covers --------------------------------------------------------------------

  // A cancel removes a held result, a cancel stops a pass that still reads rows, and a
  // start is refused. A result taken by the classifier needs a classifier pass of 136
  // row reads first, beyond the depth of the cover run.
  always_comb begin
    if (check) begin
      cover (removing_reg);
      cover (cancel_valid && flying[cancel_pass] && anom_running);
      cover (start_valid && !start_ready && u_anom.init_done);
    end
  end

  // ---- Induction helpers ---------------------------------------------------------

  // Where each pass is held: the sequencer, the read stage, the code stage or the
  // decode stage with its terminal row, one of three finish stages, or a buffer entry
  logic [3:0] stage[PASSES];

  for (genvar pass = 0; pass < PASSES; pass++) begin : g_pass
    localparam logic [PASS_W-1:0] NUMBER = PASS_W'(pass);

    wire killed = kill_valid && kill_pass == NUMBER;
    wire failed = u_anom.u_datapath.dec_valid_reg && u_anom.u_datapath.dec_ue_reg &&
        u_anom.u_datapath.dec_pass_reg == NUMBER;

    wire in_seq = anom_running && u_anom.u_seq.pass_reg == NUMBER && !killed && !failed;
    wire in_ram = u_anom.u_datapath.ram_valid_reg && u_anom.u_datapath.ram_pass_reg == NUMBER &&
        u_anom.u_datapath.ram_addr_reg[5:0] == 6'd63 && !killed && !failed;
    wire in_code = u_anom.u_datapath.code_valid_reg && u_anom.u_datapath.code_pass_reg == NUMBER &&
        u_anom.u_datapath.code_addr_reg[5:0] == 6'd63 && !killed && !failed;
    wire in_dec = u_anom.u_datapath.dec_valid_reg && u_anom.u_datapath.dec_pass_reg == NUMBER &&
        (u_anom.u_datapath.dec_ue_reg || u_anom.u_datapath.dec_row_reg == 6'd63) && !killed;
    wire in_finish1 = u_anom.u_datapath.finish1_valid_reg &&
        u_anom.u_datapath.finish1_pass_reg == NUMBER && !killed;
    wire in_finish2 = u_anom.u_datapath.finish2_valid_reg &&
        u_anom.u_datapath.finish2_pass_reg == NUMBER && !killed;
    wire in_finish3 = u_anom.u_datapath.finish3_valid_reg &&
        u_anom.u_datapath.finish3_pass_reg == NUMBER && !killed;
    wire in_entry1 = u_anom.u_results.valid_reg[1] &&
        u_anom.u_results.data1_reg[PASS_W-1:0] == NUMBER && !killed;
    wire in_entry0 = u_anom.u_results.valid_reg[0] &&
        u_anom.u_results.data0_reg[PASS_W-1:0] == NUMBER && !killed;

    wire [6:0] in_flight = {in_finish3, in_finish2, in_finish1, in_dec, in_code, in_ram, in_seq};

    // Rows of the pass that are not its terminal row
    wire row_ram = u_anom.u_datapath.ram_valid_reg && u_anom.u_datapath.ram_pass_reg == NUMBER &&
        !killed && !failed;
    wire row_code = u_anom.u_datapath.code_valid_reg && u_anom.u_datapath.code_pass_reg == NUMBER &&
        !killed && !failed;
    wire row_dec = u_anom.u_datapath.dec_valid_reg && u_anom.u_datapath.dec_pass_reg == NUMBER &&
        !killed;

    always_comb begin
      stage[pass] = 4'd0;
      if (in_ram) stage[pass] = 4'd1;
      if (in_code) stage[pass] = 4'd2;
      if (in_dec) stage[pass] = 4'd3;
      if (in_finish1) stage[pass] = 4'd4;
      if (in_finish2) stage[pass] = 4'd5;
      if (in_finish3) stage[pass] = 4'd6;
      if (in_entry1) stage[pass] = 4'd7;
      if (in_entry0) stage[pass] = 4'd8;
    end

    always_comb begin
      if (check) begin
        assert ((in_flight & (in_flight - 1'b1)) == '0);
        assert ((in_flight != '0) == flying[pass]);
        assert (!(in_entry0 && in_entry1));
        assert ((in_entry0 || in_entry1) == held[pass]);
        if (in_entry0) assert (u_anom.u_results.age0_reg == age_reg[pass]);
        if (in_entry1) assert (u_anom.u_results.age1_reg == age_reg[pass]);
        if (row_ram) assert (flying[pass] && stage[pass] <= 4'd1);
        if (row_code) assert (flying[pass] && stage[pass] <= 4'd2);
        if (row_dec) assert (flying[pass] && stage[pass] <= 4'd3);
        if (!started_pass_reg[pass]) assert (!live_reg[pass] && !closed_reg[pass]);
        assert (!before_reg[pass][pass]);
      end
    end
  end

  // Older passes are further on
  always_comb begin
    if (check) begin
      for (int pass = 0; pass < PASSES; pass++) begin
        for (int other = 0; other < PASSES; other++) begin
          if (live_reg[pass] && live_reg[other] && before_reg[other][pass])
            assert (stage[pass] > stage[other]);
          if (live_reg[pass] && live_reg[other] && pass != other)
            assert (before_reg[other][pass] != before_reg[pass][other]);
        end
      end
    end
  end

  // Unit state
  always_comb begin
    if (check) begin
      assert (anom_state != 2'd3);
      assert (u_bnn_seq.seq_state_reg != 2'd3);
      assert ($countones(live_reg) <= 2);
      if (kill_valid) assert (!live_reg[kill_pass]);
      if (u_anom.u_results.valid_reg[1]) assert (u_anom.u_results.valid_reg[0]);
    end
  end

  // Classifier link state: the pass count, the pass of the event in its pass and of
  // the event finishing, the result register and a held cancel
  wire [PASS_W-1:0] active_pass = u_bnn_seq.active_pass_reg;
  wire [PASS_W-1:0] finish_pass = u_bnn_seq.finish_pass_reg;
  wire [PASS_W-1:0] held_cancel_pass = u_bnn_seq.cancel_held_pass_reg;
  wire              kept_valid = u_bnn_seq.result_held_reg;
  wire [PASS_W-1:0] kept_pass = u_bnn_seq.result_data_reg[PASS_W-1:0];

  always_comb begin
    if (check) begin
      assert (u_bnn_seq.pass_count_reg == next_pass_reg);
      if (u_bnn_seq.seq_state_reg != 2'd0)
        assert (active_pass == next_pass_reg || active_pass == next_pass_reg - 1'b1);
      if (kept_valid) assert (started_pass_reg[kept_pass] && closed_reg[kept_pass]);
      if (u_bnn_seq.active_anom_reg) begin
        assert (active_pass == next_pass_reg - 1'b1);
        assert (!u_bnn_seq.active_failed_reg && u_bnn_seq.seq_state_reg != 2'd0);
        assert (started_pass_reg[active_pass]);
        assert (!closed_reg[active_pass] || (kept_valid && kept_pass == active_pass));
      end
      if (u_bnn_seq.finish_anom_reg) begin
        assert (u_bnn_seq.finish_valid_reg);
        assert (!u_bnn_seq.finish_failed_reg);
        if (u_bnn_seq.seq_state_reg == 2'd0) begin
          assert (finish_pass == next_pass_reg - 1'b1);
        end else begin
          assert (finish_pass == active_pass - 1'b1);
        end
        assert (started_pass_reg[finish_pass]);
        assert (!closed_reg[finish_pass] || (kept_valid && kept_pass == finish_pass));
      end
      if (u_bnn_seq.cancel_held_reg) begin
        assert (started_pass_reg[held_cancel_pass] && !closed_reg[held_cancel_pass]);
        assert (!u_bnn_seq.finish_anom_reg && !u_bnn_seq.active_anom_reg);
      end
    end
  end

endmodule
