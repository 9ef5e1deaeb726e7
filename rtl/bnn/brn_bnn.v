// ============================================================================
// brn_bnn.v : binarized network classifier with input queue and fates
// ============================================================================

`include "brn_defs.vh"

module brn_bnn (
    input  wire                          clk_free,
    input  wire                          rst_n,
    input  wire                          gate_request,
    output wire                          init_done,
    output wire                          busy,
    input  wire                          s_feat_valid,
    output wire                          s_feat_ready,
    input  wire [  `BRN_FEAT_LINK_W-1:0] s_feat_data,
    input  wire [                 2-1:0] s_feat_table_ue,
    output wire                          m_fate_valid,
    input  wire                          m_fate_ready,
    output wire [   `BRN_BNN_FATE_W-1:0] m_fate_data,
    output wire                          m_cls_valid,
    input  wire                          m_cls_ready,
    output wire [   `BRN_CLS_LINK_W-1:0] m_cls_data,
    output wire                          m_anom_start_valid,
    input  wire                          m_anom_start_ready,
    output wire [ `BRN_ANOM_START_W-1:0] m_anom_start_data,
    input  wire                          s_anom_result_valid,
    output wire                          s_anom_result_ready,
    input  wire [`BRN_ANOM_RESULT_W-1:0] s_anom_result_data,
    output wire                          anom_cancel_valid,
    output wire [  `BRN_ANOM_PASS_W-1:0] anom_cancel_pass,
    input  wire                          anom_ue_valid,
    input  wire                          anom_ue_from_pass,
    input  wire                          anom_ue_bank,
    input  wire [                 6-1:0] anom_ue_row,
    input  wire                          anom_recover_pulse,
    input  wire                          cfg_wr_valid,
    output wire                          cfg_wr_ready,
    input  wire                          cfg_wr_bank,
    input  wire [  `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [   `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [   `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    input  wire [                 2-1:0] bank_usable,
    output wire                          reload_req_valid,
    input  wire                          reload_req_ready,
    output wire                          reload_req_bank,
    output wire [                 5-1:0] reload_req_region,
    input  wire                          reload_done_valid,
    input  wire                          reload_done_ok,
    output wire                          classifier_paused,
    output wire                          m_log_valid,
    input  wire                          m_log_ready,
    output wire [  `BRN_LOG_W_ENTRY-1:0] m_log_data,
    output wire                          log_drop_pulse,
    output wire                          weight_ue_pulse,
    output wire                          network_select,
    output wire                          queue_select,
    // Parameter words found bad elsewhere, scrub clients 4, 5 and 6 in bits 0, 1 and 2
    input  wire [                 2-1:0] param_ue,
    input  wire [                 3-1:0] s_scrub_valid,
    output wire [                 3-1:0] s_scrub_ready,
    input  wire [ `BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire [                 3-1:0] scrub_rsp_valid,
    output wire [                 3-1:0] scrub_rsp_corrected,
    output wire [                 3-1:0] scrub_rsp_uncorrectable,
    output wire [3*`BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [3*`BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    input  wire                          hk_snapshot_pulse,
    output wire [                   4:0] queue_high_water
);

  // ---- Clock gate --------------------------------------------------------------------

  // Held inside the unit, so its clock tree starts at the clk_free pin
  wire clk;

  brn_clock_gate u_gate (
      .clk     (clk_free),
      .enable  (gate_request),
      .force_on(!rst_n),
      .gclk    (clk)
  );

  // ---- Fields ----------------------------------------------------------------

  localparam TAG_W = `BRN_TAG_W;
  localparam RAW_W = `BRN_RAW_W;
  localparam FEATURE_W = `BRN_FEATURE_W;
  localparam CHANNELS = `BRN_NUM_CHANNELS;
  localparam META_W = CHANNELS + 2 + RAW_W + TAG_W;
  localparam FATE_W = `BRN_BNN_FATE_W;
  localparam PASS_W = `BRN_ANOM_PASS_W;
  localparam CLS_W = `BRN_CLS_LINK_W;
  localparam ADDR_W = `BRN_NET_ROW_ADDR_W;
  localparam [5:0] CNT_DEADTIME = `BRN_CNT_DEADTIME;
  localparam [5:0] CNT_RELOAD = `BRN_CNT_RELOAD;
  localparam COUNT_W = `BRN_ERR_COUNT_W;
  localparam SCRUB_ADDR_W = `BRN_SCRUB_ADDR_W;

  wire [    TAG_W-1:0] feat_tag = s_feat_data[TAG_W-1:0];
  wire [FEATURE_W-1:0] feat_features = s_feat_data[TAG_W+:FEATURE_W];
  wire [    RAW_W-1:0] feat_raw = s_feat_data[TAG_W+FEATURE_W+:RAW_W];
  wire [ CHANNELS-1:0] feat_active = s_feat_data[TAG_W+FEATURE_W+RAW_W+:CHANNELS];
  wire                 feat_bank = feat_tag[`BRN_TAG_BANK];

  // ---- Reloads and bank state ---------------------------------------------------------

  // Anomaly rows follow the network regions, eight rows a region
  localparam [4:0] ANOM_FIRST_REGION = `BRN_ANOM_FIRST_REGION;
  wire [       4:0] anom_ue_region = ANOM_FIRST_REGION + {2'b00, anom_ue_row[5:3]};

  wire [       1:0] bank_ok;
  wire [       1:0] bank_start_ok;
  wire [       1:0] bank_paused;
  wire              weight_ue_valid;
  wire [ADDR_W-1:0] weight_ue_addr;
  wire              table_ue_valid;
  wire              table_ue_config;
  wire              table_ue_bank;
  wire [       1:0] param_ue_all;
  wire              net_scrub_ue;
  wire [ADDR_W-1:0] net_scrub_addr;
  wire              reload_active;

  brn_bnn_reload u_reload (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_usable      (bank_usable),
      .bank_ok          (bank_ok),
      .bank_start_ok    (bank_start_ok),
      .bank_paused      (bank_paused),
      .classifier_paused(classifier_paused),
      .reload_req_valid (reload_req_valid),
      .reload_req_ready (reload_req_ready),
      .reload_req_bank  (reload_req_bank),
      .reload_req_region(reload_req_region),
      .reload_done_valid(reload_done_valid),
      .reload_done_ok   (reload_done_ok),
      .weight_ue_valid  (weight_ue_valid),
      .weight_ue_addr   (weight_ue_addr),
      .table_ue_valid   (table_ue_valid),
      .table_ue_config  (table_ue_config),
      .table_ue_bank    (table_ue_bank),
      .param_ue_all     (param_ue_all),
      .net_scrub_ue     (net_scrub_ue),
      .net_scrub_addr   (net_scrub_addr),
      .anom_ue_valid    (anom_ue_valid),
      .anom_ue_bank     (anom_ue_bank),
      .anom_ue_region   (anom_ue_region),
      .active           (reload_active)
  );

  // ---- Tables and network memory ----------------------------------------------------

  wire                          tables_init_done;
  wire                          network_init_done;
  wire                          queue_init_done;
  wire                          row_valid;
  wire                          row_ready;
  wire [            ADDR_W-1:0] row_addr;
  wire [               512-1:0] row_weights;
  wire [                64-1:0] row_thresholds;
  wire                          class_rd_en;
  wire                          class_rd_bank;
  wire                          class_rsp_valid;
  wire [                16-1:0] class_rsp_margin;
  wire                          class_rsp_enable;
  wire                          class_rsp_anom_enable;
  wire [`BRN_ANOM_THRESH_W-1:0] class_rsp_anom_thresh;
  wire                          class_rsp_ue;
  wire [                   1:0] classifier_param_ue;

  wire [       3 * COUNT_W-1:0] fn_corrected_next;
  wire [       3 * COUNT_W-1:0] fn_uncorrectable_next;

  brn_bnn_tables u_tables (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (tables_init_done),
      .cfg_wr_valid           (cfg_wr_valid),
      .cfg_wr_ready           (cfg_wr_ready),
      .cfg_wr_bank            (cfg_wr_bank),
      .cfg_wr_table           (cfg_wr_table),
      .cfg_wr_addr            (cfg_wr_addr),
      .cfg_wr_data            (cfg_wr_data),
      .network_init_done      (network_init_done),
      .m_row_valid            (row_valid),
      .m_row_ready            (row_ready),
      .m_row_addr             (row_addr),
      .m_row_weights          (row_weights),
      .m_row_thresholds       (row_thresholds),
      .class_rd_en            (class_rd_en),
      .class_rd_bank          (class_rd_bank),
      .class_rsp_valid        (class_rsp_valid),
      .class_rsp_margin       (class_rsp_margin),
      .class_rsp_enable       (class_rsp_enable),
      .class_rsp_anom_enable  (class_rsp_anom_enable),
      .class_rsp_anom_thresh  (class_rsp_anom_thresh),
      .class_rsp_uncorrectable(class_rsp_ue),
      .s_scrub_valid          (s_scrub_valid[0]),
      .s_scrub_ready          (s_scrub_ready[0]),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_rsp_valid[0]),
      .scrub_rsp_corrected    (scrub_rsp_corrected[0]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[0]),
      .fn_corrected           (fn_corrected_next[0+:COUNT_W]),
      .fn_uncorrectable       (fn_uncorrectable_next[0+:COUNT_W]),
      .param_ue               (classifier_param_ue)
  );

  assign param_ue_all = param_ue | classifier_param_ue;

  wire              net_read_valid;
  wire              net_read_ready;
  wire [ADDR_W-1:0] net_read_addr;
  wire [   512-1:0] net_weights;
  wire [    64-1:0] net_thresholds;
  wire              net_uncorrectable;

  // Memory word a[8:0] of scrub client 5; 512 and up are answered at once with no flag
  wire              net_scrub_hole = s_scrub_valid[1] && (s_scrub_addr[SCRUB_ADDR_W-1:ADDR_W] != 0);
  wire              net_scrub_valid = s_scrub_valid[1] && !net_scrub_hole;
  wire              net_scrub_ready;
  wire              net_scrub_rsp_valid;
  wire              net_scrub_corrected;
  wire              net_read_corrected;
  wire              network_ram_select;
  reg               net_hole_s1_reg;
  reg               net_hole_s2_reg;

  // The memory bounds a scrub's wait itself, and its flags carry the response valid
  /* verilator lint_off PINCONNECTEMPTY */
  brn_row_mem #(
      .SCRUB_EN(1)
  ) u_netmem (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (network_init_done),
      .s_read_valid           (net_read_valid),
      .s_read_ready           (net_read_ready),
      .s_read_addr            (net_read_addr),
      .rsp_valid              (),
      .rsp_weights            (net_weights),
      .rsp_thresholds         (net_thresholds),
      .rsp_corrected          (net_read_corrected),
      .rsp_uncorrectable      (net_uncorrectable),
      .s_write_valid          (row_valid),
      .s_write_ready          (row_ready),
      .s_write_addr           (row_addr),
      .s_write_weights        (row_weights),
      .s_write_thresholds     (row_thresholds),
      .s_scrub_valid          (net_scrub_valid),
      .s_scrub_ready          (net_scrub_ready),
      .s_scrub_addr           (s_scrub_addr[ADDR_W-1:0]),
      .scrub_rsp_valid        (net_scrub_rsp_valid),
      .scrub_rsp_addr         (net_scrub_addr),
      .scrub_rsp_corrected    (net_scrub_corrected),
      .scrub_rsp_uncorrectable(net_scrub_ue),
      .scrub_waiting          (),
      .cs_active              (network_ram_select)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (!rst_n) begin
      net_hole_s1_reg <= 1'b0;
      net_hole_s2_reg <= 1'b0;
    end else begin
      net_hole_s1_reg <= net_scrub_hole && network_init_done;
      net_hole_s2_reg <= net_hole_s1_reg;
    end
  end

  assign s_scrub_ready[1] = (net_scrub_valid && net_scrub_ready) || (net_scrub_hole && network_init_done);
  assign scrub_rsp_valid[1] = net_scrub_rsp_valid || net_hole_s2_reg;
  assign scrub_rsp_corrected[1] = net_scrub_corrected;
  assign scrub_rsp_uncorrectable[1] = net_scrub_ue;

  // The memory flags a corrected row once per upset
  assign fn_corrected_next[COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, net_read_corrected};
  assign fn_uncorrectable_next[COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, net_uncorrectable};

  assign init_done = tables_init_done && network_init_done && queue_init_done;

  // ---- Arrivals -----------------------------------------------------------------------

  wire                 fate_fifo_ready;
  wire                 queue_full;
  wire                 queue_empty;
  wire                 queue_pop;
  wire                 queue_rsp_valid;
  wire [FEATURE_W-1:0] queue_rsp_features;
  wire [   META_W-1:0] queue_rsp_meta;
  wire                 queue_rsp_features_ue;
  wire                 queue_rsp_meta_ue;
  wire [        4-1:0] queue_rsp_entry;
  wire [        2-1:0] queue_rsp_bank_parity;
  wire                 queue_ram_select;

  // A full queue never holds the link, because such an arrival ends at once with a fate
  assign s_feat_ready = init_done && fate_fifo_ready;

  wire arrival = s_feat_valid && s_feat_ready;
  wire arrival_push = arrival && !queue_full;
  wire arrival_fate = arrival && queue_full;
  wire arrival_reload = classifier_paused || !bank_ok[feat_bank];
  wire [FATE_W-1:0] arrival_fate_data = {
    1'b0, feat_tag[`BRN_TAG_PARITY], arrival_reload ? CNT_RELOAD : CNT_DEADTIME
  };

  wire [4:0] queue_count;

  /* verilator lint_off PINCONNECTEMPTY */
  brn_bnn_queue #(
      .FEATURE_W(FEATURE_W),
      .META_W   (META_W)
  ) u_queue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .init_done                 (queue_init_done),
      .push                      (arrival_push),
      .push_features             (feat_features),
      .push_meta                 ({feat_active, s_feat_table_ue, feat_raw, feat_tag}),
      .push_bank_parity          ({feat_bank, feat_tag[`BRN_TAG_PARITY]}),
      .pop                       (queue_pop),
      .count                     (queue_count),
      .full                      (queue_full),
      .empty                     (queue_empty),
      .rsp_valid                 (queue_rsp_valid),
      .rsp_features              (queue_rsp_features),
      .rsp_meta                  (queue_rsp_meta),
      .rsp_features_uncorrectable(queue_rsp_features_ue),
      .rsp_meta_uncorrectable    (queue_rsp_meta_ue),
      .rsp_entry                 (queue_rsp_entry),
      .rsp_bank_parity           (queue_rsp_bank_parity),
      .cs_active                 (queue_ram_select),
      .s_scrub_valid             (s_scrub_valid[2]),
      .s_scrub_ready             (s_scrub_ready[2]),
      .s_scrub_addr              (s_scrub_addr),
      .scrub_rsp_valid           (scrub_rsp_valid[2]),
      .scrub_rsp_corrected       (scrub_rsp_corrected[2]),
      .scrub_rsp_uncorrectable   (scrub_rsp_uncorrectable[2]),
      .fn_corrected              (fn_corrected_next[2*COUNT_W+:COUNT_W]),
      .fn_uncorrectable          (fn_uncorrectable_next[2*COUNT_W+:COUNT_W])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---- Sequencer and datapath ------------------------------------------------------------

  wire                      dp_issue;
  wire [             8-1:0] dp_issue_row;
  wire                      dp_issue_event;
  wire                      dp_load_features;
  wire [     FEATURE_W-1:0] dp_features;
  wire                      dp_ram_stage_valid;
  wire                      dp_code_stage_valid;
  wire                      dp_ue_valid;
  wire [             8-1:0] dp_ue_row;
  wire                      dp_ue_event;
  wire                      dp_busy;
  wire                      score_valid;
  wire                      score_event;
  wire [             3-1:0] score_row;
  wire [4*`BRN_SCORE_W-1:0] score_values;
  wire                      final_valid;
  wire                      final_event;
  wire [  `BRN_CLASS_W-1:0] final_class;
  wire [  `BRN_SCORE_W-1:0] final_best;
  wire [  `BRN_SCORE_W-1:0] final_second;
  wire                      final_take;
  wire                      argmax_busy;
  wire                      done_valid;
  wire                      done_ready;
  wire [        FATE_W-1:0] done_fate;
  wire                      done_has_class;
  wire [         CLS_W-1:0] done_class_data;
  wire [`BRN_LOG_ARG_W-1:0] table_ue_arg;
  wire                      recover_valid;
  wire                      anom_refused_valid;
  wire                      anom_missed_valid;
  wire [        PASS_W-1:0] anom_missed_pass;
  wire                      queue_ue_valid;
  wire [             4-1:0] queue_ue_entry;
  wire                      seq_busy;

  brn_bnn_seq #(
      .META_W(META_W)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .queue_empty          (queue_empty),
      .queue_pop            (queue_pop),
      .queue_rsp_valid      (queue_rsp_valid),
      .queue_rsp_features   (queue_rsp_features),
      .queue_rsp_meta       (queue_rsp_meta),
      .queue_rsp_features_ue(queue_rsp_features_ue),
      .queue_rsp_meta_ue    (queue_rsp_meta_ue),
      .queue_rsp_entry      (queue_rsp_entry),
      .queue_rsp_bank_parity(queue_rsp_bank_parity),
      .class_rd_en          (class_rd_en),
      .class_rd_bank        (class_rd_bank),
      .class_rsp_valid      (class_rsp_valid),
      .class_rsp_margin     (class_rsp_margin),
      .class_rsp_enable     (class_rsp_enable),
      .class_rsp_anom_enable(class_rsp_anom_enable),
      .class_rsp_anom_thresh(class_rsp_anom_thresh),
      .class_rsp_ue         (class_rsp_ue),
      .bank_start_ok        (bank_start_ok),
      .bank_paused          (bank_paused),
      .net_read_valid       (net_read_valid),
      .net_read_ready       (net_read_ready),
      .net_read_addr        (net_read_addr),
      .dp_issue             (dp_issue),
      .dp_issue_row         (dp_issue_row),
      .dp_issue_event       (dp_issue_event),
      .dp_load_features     (dp_load_features),
      .dp_features          (dp_features),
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
      .final_take           (final_take),
      .done_valid           (done_valid),
      .done_ready           (done_ready),
      .done_fate            (done_fate),
      .done_has_class       (done_has_class),
      .done_class_data      (done_class_data),
      .weight_ue_valid      (weight_ue_valid),
      .weight_ue_addr       (weight_ue_addr),
      .table_ue_valid       (table_ue_valid),
      .table_ue_arg         (table_ue_arg),
      .table_ue_config      (table_ue_config),
      .table_ue_bank        (table_ue_bank),
      .queue_ue_valid       (queue_ue_valid),
      .queue_ue_entry       (queue_ue_entry),
      .recover_valid        (recover_valid),
      .m_anom_start_valid   (m_anom_start_valid),
      .m_anom_start_ready   (m_anom_start_ready),
      .m_anom_start_data    (m_anom_start_data),
      .s_anom_result_valid  (s_anom_result_valid),
      .s_anom_result_ready  (s_anom_result_ready),
      .s_anom_result_data   (s_anom_result_data),
      .anom_cancel_valid    (anom_cancel_valid),
      .anom_cancel_pass     (anom_cancel_pass),
      .anom_refused_valid   (anom_refused_valid),
      .anom_missed_valid    (anom_missed_valid),
      .anom_missed_pass     (anom_missed_pass),
      .busy                 (seq_busy)
  );

  brn_bnn_datapath u_datapath (
      .clk              (clk),
      .rst_n            (rst_n),
      .issue            (dp_issue),
      .issue_row        (dp_issue_row),
      .issue_event      (dp_issue_event),
      .rsp_weights      (net_weights),
      .rsp_thresholds   (net_thresholds),
      .rsp_uncorrectable(net_uncorrectable),
      .load_features    (dp_load_features),
      .features         (dp_features),
      .ram_stage_valid  (dp_ram_stage_valid),
      .code_stage_valid (dp_code_stage_valid),
      .ue_valid         (dp_ue_valid),
      .ue_row           (dp_ue_row),
      .ue_event         (dp_ue_event),
      .score_valid      (score_valid),
      .score_event      (score_event),
      .score_row        (score_row),
      .score_values     (score_values),
      .busy             (dp_busy)
  );

  brn_bnn_argmax u_argmax (
      .clk         (clk),
      .rst_n       (rst_n),
      .score_valid (score_valid),
      .score_event (score_event),
      .score_row   (score_row),
      .score_values(score_values),
      .final_valid (final_valid),
      .final_event (final_event),
      .final_class (final_class),
      .final_best  (final_best),
      .final_second(final_second),
      .final_take  (final_take),
      .busy        (argmax_busy)
  );

  // ---- Results ---------------------------------------------------------------------------

  wire result_busy;

  brn_bnn_result u_result (
      .clk              (clk),
      .rst_n            (rst_n),
      .arrival_fate     (arrival_fate),
      .arrival_fate_data(arrival_fate_data),
      .done_valid       (done_valid),
      .done_ready       (done_ready),
      .done_fate        (done_fate),
      .done_has_class   (done_has_class),
      .done_class_data  (done_class_data),
      .fate_fifo_ready  (fate_fifo_ready),
      .m_fate_valid     (m_fate_valid),
      .m_fate_ready     (m_fate_ready),
      .m_fate_data      (m_fate_data),
      .m_cls_valid      (m_cls_valid),
      .m_cls_ready      (m_cls_ready),
      .m_cls_data       (m_cls_data),
      .busy             (result_busy)
  );

  // ---- Event log ----------------------------------------------------------------------------

  wire log_busy;

  brn_bnn_log u_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .weight_ue_valid   (weight_ue_valid),
      .weight_ue_addr    (weight_ue_addr),
      .table_ue_valid    (table_ue_valid),
      .table_ue_arg      (table_ue_arg),
      .table_ue_config   (table_ue_config),
      .queue_ue_valid    (queue_ue_valid),
      .queue_ue_entry    (queue_ue_entry),
      .recover_valid     (recover_valid),
      .anom_ue_valid     (anom_ue_valid && anom_ue_from_pass),
      .anom_ue_addr      ({anom_ue_bank, anom_ue_row}),
      .anom_missed_valid (anom_missed_valid),
      .anom_missed_pass  (anom_missed_pass),
      .anom_refused_valid(anom_refused_valid),
      .anom_refused_pass (m_anom_start_data[2*FEATURE_W+1+:PASS_W]),
      .anom_recover_valid(anom_recover_pulse),
      .m_log_valid       (m_log_valid),
      .m_log_ready       (m_log_ready),
      .m_log_data        (m_log_data),
      .log_drop_pulse    (log_drop_pulse),
      .weight_ue_pulse   (weight_ue_pulse),
      .busy              (log_busy)
  );

  // ---- Activity -------------------------------------------------------------------------------

  // A scrub access keeps the clock for its response and a write-back behind it
  reg [2:0] scrub_due_reg;

  always @(posedge clk) begin
    if (!rst_n) scrub_due_reg <= 3'b000;
    else scrub_due_reg <= {scrub_due_reg[1:0], |(s_scrub_valid & s_scrub_ready)};
  end

  // ---- Memory selects -------------------------------------------------------------------------

  // Both selects are counted one tick late, so no path runs from an input to them.
  // The registers hold the clock for one more tick to fall again.
  reg network_select_reg;
  reg queue_select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      network_select_reg <= 1'b0;
      queue_select_reg   <= 1'b0;
    end else begin
      network_select_reg <= network_ram_select;
      queue_select_reg   <= queue_ram_select;
    end
  end

  assign network_select = network_select_reg;
  assign queue_select = queue_select_reg;

  assign busy = !init_done || !queue_empty || seq_busy || dp_busy || argmax_busy || (|scrub_due_reg) ||
      result_busy || row_valid || log_busy || reload_active || network_select_reg || queue_select_reg;


  // ---- Queue high-water mark ---------------------------------------------------------------

  reg [4:0] queue_high_reg;

  always @(posedge clk) begin
    if (!rst_n) queue_high_reg <= 5'd0;
    else if (hk_snapshot_pulse || queue_count > queue_high_reg) queue_high_reg <= queue_count;
  end

  assign queue_high_water = queue_high_reg;

  // ---- Functional error report -----------------------------------------------

  // The flags leave a register so that no unit input reaches them in the same tick
  brn_err_report #(
      .WIDTH(3 * COUNT_W)
  ) u_err_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .we                (1'b1),
      .corrected_next    (fn_corrected_next),
      .uncorrectable_next(fn_uncorrectable_next),
      .corrected         (fn_corrected),
      .uncorrectable     (fn_uncorrectable)
  );

endmodule
