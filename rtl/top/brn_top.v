// ============================================================================
// brn_top.v : Beroun-BNN event processor top level
// ============================================================================

`include "brn_defs.vh"

module brn_top (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [`BRN_NUM_LANES*`BRN_SAMPLE_W-1:0] adc_data,
    input  wire                                    adc_frame,
    input  wire [                `BRN_SENSE_W-1:0] sense_data,
    input  wire [                 `BRN_RAIL_W-1:0] sense_rail,
    input  wire                                    sense_strobe,
    input  wire                                    pps,
    output wire                                    spi_sclk,
    output wire                                    spi_cs_n,
    output wire                                    spi_mosi,
    input  wire                                    spi_miso,
    input  wire                                    s_axil_awvalid,
    output wire                                    s_axil_awready,
    input  wire [                            11:0] s_axil_awaddr,
    input  wire                                    s_axil_wvalid,
    output wire                                    s_axil_wready,
    input  wire [                            31:0] s_axil_wdata,
    input  wire [                             3:0] s_axil_wstrb,
    output wire                                    s_axil_bvalid,
    input  wire                                    s_axil_bready,
    output wire [                             1:0] s_axil_bresp,
    input  wire                                    s_axil_arvalid,
    output wire                                    s_axil_arready,
    input  wire [                            11:0] s_axil_araddr,
    output wire                                    s_axil_rvalid,
    input  wire                                    s_axil_rready,
    output wire [                            31:0] s_axil_rdata,
    output wire [                             1:0] s_axil_rresp,
    output wire                                    m_axis_tvalid,
    input  wire                                    m_axis_tready,
    output wire [                            31:0] m_axis_tdata,
    output wire                                    m_axis_tlast,
    output wire [              `BRN_NUM_RAILS-1:0] rail_en,
    output wire [           `BRN_NUM_CHANNELS-1:0] chan_en,
    output wire                                    irq
);

  localparam INGRESS_LATENCY = 4;

  // ---- System bus -------------------------------------------------------------

  wire [`BRN_TICK_W-1:0] local_tick;
  wire [`BRN_MTIME_W-1:0] mission_time;
  wire second_tick;
  wire cur_parity;
  wire cur_bank;
  wire processing_en;
  wire boundary_pulse;
  wire [1:0] bank_usable;
  wire [`BRN_NUM_CHANNELS-1:0] chan_active;
  wire log_en;
  wire [`BRN_NUM_GATES-1:0] gate_request;
  wire [`BRN_NUM_SELECTS-1:0] sram_select;
  wire [`BRN_NUM_LOG_SOURCES-1:0] log_drop_pulse;

  // ---- Configuration write bus ------------------------------------------------------

  wire cfg_wr_valid;
  wire cfg_wr_bank;
  wire [`BRN_CFG_TABLE_W-1:0] cfg_wr_table;
  wire [`BRN_CFG_ADDR_W-1:0] cfg_wr_addr;
  wire [`BRN_CFG_DATA_W-1:0] cfg_wr_data;
  wire ingress_cfg_ready;
  wire shaper_cfg_ready;
  wire coinc_cfg_ready;
  wire feat_cfg_ready;
  wire bnn_cfg_ready;
  wire tlm_cfg_ready;
  wire anom_cfg_ready;
  wire                                 cfg_wr_ready = ingress_cfg_ready | shaper_cfg_ready |
      coinc_cfg_ready | feat_cfg_ready | bnn_cfg_ready | tlm_cfg_ready | anom_cfg_ready;

  // ---- Event log sources ----------------------------------------------------------

  wire [`BRN_NUM_LOG_SOURCES-1:0] log_valid;
  wire [`BRN_NUM_LOG_SOURCES-1:0] log_ready;
  wire [`BRN_NUM_LOG_SOURCES*`BRN_LOG_W_ENTRY-1:0] log_data;
  wire [`BRN_NUM_LOG_SOURCES-1:0] unit_drop_pulse;
  wire tlm_drop_pulse;

  // ---- Scrub clients ------------------------------------------------------------------

  localparam KINDS = `BRN_NUM_MEM_KINDS;
  localparam COUNT_W = `BRN_ERR_COUNT_W;

  wire [              KINDS-1:0] scrub_req_ready;
  wire [              KINDS-1:0] scrub_rsp_valid;
  wire [              KINDS-1:0] scrub_rsp_corrected;
  wire [              KINDS-1:0] scrub_rsp_uncorrectable;
  wire [      COUNT_W*KINDS-1:0] mem_fn_corrected;
  wire [      COUNT_W*KINDS-1:0] mem_fn_uncorrectable;
  wire [                   31:0] scrub_status;
  wire [`BRN_SCRUB_PERIOD_W-1:0] scrub_period;

  wire [              KINDS-1:0] scrub_req_valid;
  wire [  `BRN_SCRUB_ADDR_W-1:0] scrub_req_addr;
  // Ingress, shaper and coincidence run on the free clock, so they need no wake-up
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              KINDS-1:0] scrub_req_pending;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           32*KINDS-1:0] mem_err_counts;
  wire [                   31:0] scrub_pass_ticks;
  wire [                   31:0] scrub_passes;
  wire                           scrub_slow_pulse;
  // No unit uses the pass start, the shaper heals only channels found upset
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           scrub_pass_pulse;
  /* verilator lint_on UNUSEDSIGNAL */

  // The counter client answers in order, so its response address goes unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  `BRN_SCRUB_ADDR_W-1:0] hist_scrub_rsp_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign log_drop_pulse = unit_drop_pulse | {{(`BRN_NUM_LOG_SOURCES - 1) {1'b0}}, tlm_drop_pulse};

  // Uncorrectable parameter words of each bank, for the reload requests of the classifier
  wire [1:0] ingress_param_ue;
  wire [1:0] shaper_param_ue;
  wire [1:0] coinc_param_ue;
  wire [1:0] feat_param_ue;
  wire [1:0] tlm_param_ue;
  wire [1:0] param_ue = ingress_param_ue | shaper_param_ue | coinc_param_ue | feat_param_ue | tlm_param_ue;

  // ---- Telemetry extras -------------------------------------------------------------

  wire raw_en;
  wire [15:0] raw_rate;
  wire [7:0] raw_burst;
  wire [2*`BRN_BANK_RECORD_W-1:0] bank_records;
  wire hk_due;
  wire [`BRN_HK_DATA_W-1:0] hk_data;
  wire raw_cnt_valid;
  wire raw_cnt_parity;
  wire raw_cnt_sent;
  wire [1:0] raw_holds_parity;
  wire hk_skip_pulse;
  wire hk_snapshot_pulse;
  wire [4:0] queue_high_water;
  wire [4:0] slot_high_water;
  wire [47:0] rail_current;
  wire [47:0] rail_baseline;
  wire [31:0] rail_trips;


  // ---- Initialization ---------------------------------------------------------------

  wire ingress_init_done;
  wire shaper_init_done;
  wire coinc_init_done;
  wire feat_init_done;
  wire bnn_init_done;
  wire hist_init_done;
  wire tlm_init_done;
  wire anom_init_done;
  wire                                 init_done = ingress_init_done & shaper_init_done &
      coinc_init_done & feat_init_done & bnn_init_done & hist_init_done & tlm_init_done &
      anom_init_done;

  // ---- Event links ------------------------------------------------------------------

  wire smp_valid;
  wire [`BRN_LANE_W-1:0] smp_slot;
  wire [`BRN_NUM_LANES*(`BRN_SAMPLE_W+1)-1:0] smp_value;
  wire [`BRN_NUM_LANES-1:0] smp_trigger;
  wire [`BRN_TAG_W-1:0] smp_tag;
  wire [`BRN_NUM_LANES-1:0] trig_valid;
  wire [`BRN_LANE_W-1:0] trig_slot;
  wire [`BRN_TAG_W-1:0] trig_tag;

  wire [`BRN_NUM_LANES-1:0] pk_valid;
  wire [`BRN_NUM_LANES*`BRN_CHANNEL_W-1:0] pk_channel;
  wire [`BRN_NUM_LANES*`BRN_TAG_W-1:0] pk_tag;
  wire [`BRN_NUM_LANES*`BRN_HEIGHT_W-1:0] pk_height;
  wire [`BRN_NUM_LANES-1:0] pk_pileup;
  wire [`BRN_NUM_LANES-1:0] pk_settle;

  wire evt_valid;
  wire evt_ready;
  wire [`BRN_EVENT_W-1:0] evt_data;
  wire coinc_fate_valid;
  wire coinc_fate_ready;
  wire [`BRN_FATE_W-1:0] coinc_fate_data;
  wire created_valid;
  wire created_parity;
  wire created_deadtime;
  wire [1:0] holds_parity;

  wire feat_valid;
  wire feat_ready;
  wire [`BRN_FEAT_LINK_W-1:0] feat_data;
  wire [1:0] feat_table_ue;
  wire feat_busy;

  wire bnn_fate_valid;
  wire bnn_fate_ready;
  wire [`BRN_BNN_FATE_W-1:0] bnn_fate_data;
  wire cls_valid;
  wire cls_ready;
  wire [`BRN_CLS_LINK_W-1:0] cls_data;
  wire classifier_paused;
  wire weight_ue_pulse;
  wire bnn_busy;

  // ---- Anomaly link -----------------------------------------------------------------

  wire anom_start_valid;
  wire anom_start_ready;
  wire [`BRN_ANOM_START_W-1:0] anom_start_data;
  wire anom_result_valid;
  wire anom_result_ready;
  wire [`BRN_ANOM_RESULT_W-1:0] anom_result_data;
  wire anom_cancel_valid;
  wire [`BRN_ANOM_PASS_W-1:0] anom_cancel_pass;
  wire anom_ue_valid;
  wire anom_ue_from_pass;
  wire anom_ue_bank;
  wire [5:0] anom_ue_row;
  wire anom_recover_pulse;
  wire anom_busy;

  // ---- Histogram and telemetry links ---------------------------------------------

  wire [1:0] half_free;
  wire half_closed_valid;
  wire half_closed_parity;
  wire half_valid;
  wire half_ready;
  wire half_parity;
  wire half_flush;
  wire cnt_valid;
  wire cnt_ready;
  wire [`BRN_COUNTER_W-1:0] cnt_data;
  wire cnt_last;
  wire [`BRN_NUM_COUNTERS-1:0] cnt_invalid;
  wire hist_busy;
  wire hdr_parity;
  wire [`BRN_PERIOD_RECORD_W-1:0] hdr_record;
  wire [`BRN_NUM_CHANNELS-1:0] hdr_chan_mask;
  wire hist_sent;
  wire tlm_busy;

  // ---- Configuration links ---------------------------------------------------------

  wire rec_wr_valid;
  wire rec_wr_bank;
  wire [`BRN_SOURCE_W-1:0] rec_wr_source;
  wire [`BRN_VERSION_W-1:0] rec_wr_version;
  wire rec_wr_intact;
  wire rec_wr_bad;
  wire activate_valid;
  wire activate_ready;
  wire activate_bank;
  wire activate_safe;
  wire swap_set_valid;
  wire swap_clear_valid;
  wire reboot_req;
  wire cfg_busy;
  wire cfg_gate_busy;
  wire [9:0] boot_status;
  wire boot_done_pulse;
  wire [3:0] spi_div;
  wire [15:0] flash_timeout;
  wire reload_req_valid;
  wire reload_req_ready;
  wire reload_req_bank;
  wire [4:0] reload_req_region;
  wire reload_done_valid;
  wire reload_done_ok;

  // ---- Upload links -----------------------------------------------------------------

  wire upl_cmd_valid;
  wire [7:0] upl_cmd_op;
  wire [15:0] upl_cmd_value;
  wire upl_cmd_accept;
  wire pb_req_valid;
  wire pb_req_ready;
  wire pb_req_we;
  wire [`BRN_PB_ADDR_W-1:0] pb_req_addr;
  wire [31:0] pb_req_wdata;
  wire pb_rsp_valid;
  wire [31:0] pb_rsp_data;
  wire [31:0] upload_status;
  wire [31:0] flash_crc;
  wire upload_busy;
  wire upload_done_pulse;

  // ---- Latch-up supervisor links -----------------------------------------------------

  wire [`BRN_NUM_RAILS-1:0] rail_en_req;
  wire [`BRN_NUM_CHANNELS-1:0] chan_en_req;
  wire [47:0] rail_delta;
  wire [47:0] rail_on_step;
  wire [63:0] rail_chmask;
  wire [191:0] chan_step;
  wire [11:0] rail_tol;
  wire [6:0] rail_holdoff_ms;
  wire [11:0] rail_settle;
  wire [11:0] rail_mask_time;
  wire [7:0] rail_window;
  wire [3:0] rail_base_shift;
  wire cmd_clear_valid;
  wire cmd_notice_valid;
  wire [`BRN_RAIL_W-1:0] cmd_rail;
  wire [`BRN_SENSE_W-1:0] cmd_value;
  wire [`BRN_NUM_CHANNELS-1:0] latchup_mask;
  wire [31:0] rail_status;
  wire rail_dead_pulse;

  // ---- Clock-gate requests ------------------------------------------------------------

  // Each gated unit holds its own clock gate on the free-running clock, and brn_top
  // forms only the requests. A request wakes its unit in the same tick; an unfinished
  // memory initialization keeps the gate open so the zero pass runs to its end.
  wire cfg_for_feat = cfg_wr_valid &&
      ((cfg_wr_table == `BRN_TABLE_GAIN) || (cfg_wr_table == `BRN_TABLE_THERMO));
  wire cfg_for_bnn = cfg_wr_valid &&
      ((cfg_wr_table == `BRN_TABLE_CLASSIFIER) || (cfg_wr_table == `BRN_TABLE_NETWORK));
  wire cfg_for_tlm = cfg_wr_valid && (cfg_wr_table == `BRN_TABLE_PRESCALE);
  wire cfg_for_anom = cfg_wr_valid && (cfg_wr_table == `BRN_TABLE_ANOMALY);

  // A scrub request keeps its unit clocked until the response
  wire scrub_for_feat = scrub_req_pending[`BRN_MEM_FEAT];
  wire scrub_for_bnn = scrub_req_pending[`BRN_MEM_CLASSIFIER] || scrub_req_pending[`BRN_MEM_NETWORK] ||
      scrub_req_pending[`BRN_MEM_QUEUE];
  wire scrub_for_hist = scrub_req_pending[`BRN_MEM_COUNTERS];
  wire scrub_for_tlm = scrub_req_pending[`BRN_MEM_PRESCALE];
  wire scrub_for_cfg = scrub_req_pending[`BRN_MEM_CFG];
  wire scrub_for_anom = scrub_req_pending[`BRN_MEM_ANOMALY];

  assign gate_request[`BRN_GATE_FEAT] = feat_busy || !feat_init_done || evt_valid || cfg_for_feat ||
      scrub_for_feat;
  assign gate_request[`BRN_GATE_BNN] = bnn_busy || !bnn_init_done || feat_valid || cfg_for_bnn ||
      reload_done_valid || reload_req_valid || (|param_ue) || scrub_for_bnn || hk_snapshot_pulse ||
      anom_result_valid || anom_ue_valid || anom_recover_pulse;
  assign gate_request[`BRN_GATE_HIST] = hist_busy || !hist_init_done || boundary_pulse ||
      (|trig_valid) || created_valid || coinc_fate_valid || bnn_fate_valid || raw_cnt_valid ||
      scrub_for_hist;
  assign gate_request[`BRN_GATE_TLM] = tlm_busy || !tlm_init_done || half_valid || cnt_valid ||
      cls_valid || (|log_valid) || cfg_for_tlm || hk_due || scrub_for_tlm;
  assign gate_request[`BRN_GATE_CFG] = cfg_gate_busy || reboot_req || reload_req_valid ||
      activate_ready || half_closed_valid || boundary_pulse || upl_cmd_valid || pb_req_valid ||
      scrub_for_cfg;
  assign gate_request[`BRN_GATE_ANOM] = anom_busy || !anom_init_done || anom_start_valid ||
      anom_cancel_valid || cfg_for_anom || scrub_for_anom;

  // ---- Units ------------------------------------------------------------------------

  brn_scrub #(
      .CLIENT_EN({KINDS{1'b1}})
  ) u_scrub (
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
      .mem_fn_corrected       (mem_fn_corrected),
      .mem_fn_uncorrectable   (mem_fn_uncorrectable),
      .scrub_status           (scrub_status),
      .mem_err_counts         (mem_err_counts),
      .scrub_pass_ticks       (scrub_pass_ticks),
      .scrub_passes           (scrub_passes),
      .scrub_slow_pulse       (scrub_slow_pulse),
      .scrub_pass_pulse       (scrub_pass_pulse),
      .m_log_valid            (log_valid[`BRN_LOG_SRC_SCRUB]),
      .m_log_ready            (log_ready[`BRN_LOG_SRC_SCRUB]),
      .m_log_data             (log_data[`BRN_LOG_SRC_SCRUB*`BRN_LOG_W_ENTRY+:`BRN_LOG_W_ENTRY]),
      .log_drop_pulse         (unit_drop_pulse[`BRN_LOG_SRC_SCRUB])
  );

  brn_sys u_sys (
      .clk              (clk),
      .rst_n            (rst_n),
      .pps              (pps),
      .init_done        (init_done),
      .irq              (irq),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .local_tick       (local_tick),
      .mission_time     (mission_time),
      .second_tick      (second_tick),
      .cur_parity       (cur_parity),
      .cur_bank         (cur_bank),
      .processing_en    (processing_en),
      .boundary_pulse   (boundary_pulse),
      .bank_usable      (bank_usable),
      .chan_active      (chan_active),
      .log_en           (log_en),
      .rec_wr_valid     (rec_wr_valid),
      .rec_wr_bank      (rec_wr_bank),
      .rec_wr_source    (rec_wr_source),
      .rec_wr_version   (rec_wr_version),
      .rec_wr_intact    (rec_wr_intact),
      .rec_wr_bad       (rec_wr_bad),
      .activate_valid   (activate_valid),
      .activate_ready   (activate_ready),
      .activate_bank    (activate_bank),
      .activate_safe    (activate_safe),
      .swap_set_valid   (swap_set_valid),
      .swap_clear_valid (swap_clear_valid),
      .reboot_req       (reboot_req),
      .cfg_busy         (cfg_busy),
      .boot_status      (boot_status),
      .boot_done_pulse  (boot_done_pulse),
      .spi_div          (spi_div),
      .flash_timeout    (flash_timeout),
      .half_free        (half_free),
      .classifier_paused(classifier_paused),
      .weight_ue_pulse  (weight_ue_pulse),
      .hist_sent_pulse  (hist_sent),
      .hdr_parity       (hdr_parity),
      .hdr_record       (hdr_record),
      .hdr_chan_mask    (hdr_chan_mask),
      .scrub_status     (scrub_status),
      .mem_err_counts   (mem_err_counts),
      .scrub_pass_ticks (scrub_pass_ticks),
      .scrub_passes     (scrub_passes),
      .scrub_slow_pulse (scrub_slow_pulse),
      .scrub_period     (scrub_period),
      .upl_cmd_valid    (upl_cmd_valid),
      .upl_cmd_op       (upl_cmd_op),
      .upl_cmd_value    (upl_cmd_value),
      .upl_cmd_accept   (upl_cmd_accept),
      .pb_req_valid     (pb_req_valid),
      .pb_req_ready     (pb_req_ready),
      .pb_req_we        (pb_req_we),
      .pb_req_addr      (pb_req_addr),
      .pb_req_wdata     (pb_req_wdata),
      .pb_rsp_valid     (pb_rsp_valid),
      .pb_rsp_data      (pb_rsp_data),
      .upload_status    (upload_status),
      .flash_crc        (flash_crc),
      .upload_busy      (upload_busy),
      .upload_done_pulse(upload_done_pulse),
      .raw_en           (raw_en),
      .raw_rate         (raw_rate),
      .raw_burst        (raw_burst),
      .bank_records     (bank_records),
      .raw_cnt_valid    (raw_cnt_valid),
      .raw_cnt_sent     (raw_cnt_sent),
      .hk_due           (hk_due),
      .hk_skip_pulse    (hk_skip_pulse),
      .hk_data          (hk_data),
      .queue_high_water (queue_high_water),
      .slot_high_water  (slot_high_water),
      .rail_current     (rail_current),
      .rail_baseline    (rail_baseline),
      .rail_trips       (rail_trips),
      .rail_en_req      (rail_en_req),
      .chan_en_req      (chan_en_req),
      .rail_delta       (rail_delta),
      .rail_on_step     (rail_on_step),
      .rail_chmask      (rail_chmask),
      .chan_step        (chan_step),
      .rail_tol         (rail_tol),
      .rail_holdoff_ms  (rail_holdoff_ms),
      .rail_settle      (rail_settle),
      .rail_mask_time   (rail_mask_time),
      .rail_window      (rail_window),
      .rail_base_shift  (rail_base_shift),
      .cmd_clear_valid  (cmd_clear_valid),
      .cmd_notice_valid (cmd_notice_valid),
      .cmd_rail         (cmd_rail),
      .cmd_value        (cmd_value),
      .latchup_mask     (latchup_mask),
      .rail_status      (rail_status),
      .rail_dead_pulse  (rail_dead_pulse),
      .m_log_valid      (log_valid[`BRN_LOG_SRC_SYS]),
      .m_log_ready      (log_ready[`BRN_LOG_SRC_SYS]),
      .m_log_data       (log_data[`BRN_LOG_SRC_SYS*`BRN_LOG_W_ENTRY+:`BRN_LOG_W_ENTRY]),
      .log_drop_pulse   (log_drop_pulse),
      .gate_request     (gate_request),
      .sram_select      (sram_select)
  );

  assign unit_drop_pulse[`BRN_LOG_SRC_SYS] = 1'b0;

  brn_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
      .adc_frame(adc_frame),
      .local_tick(local_tick),
      .cur_parity(cur_parity),
      .cur_bank(cur_bank),
      .processing_en(processing_en),
      .chan_active(chan_active),
      .cfg_wr_valid(cfg_wr_valid),
      .cfg_wr_ready(ingress_cfg_ready),
      .cfg_wr_bank(cfg_wr_bank),
      .cfg_wr_table(cfg_wr_table),
      .cfg_wr_addr(cfg_wr_addr),
      .cfg_wr_data(cfg_wr_data),
      .smp_valid(smp_valid),
      .smp_slot(smp_slot),
      .smp_value(smp_value),
      .smp_trigger(smp_trigger),
      .smp_tag(smp_tag),
      .trig_valid(trig_valid),
      .trig_slot(trig_slot),
      .trig_tag(trig_tag),
      .m_log_valid(log_valid[`BRN_LOG_SRC_INGRESS]),
      .m_log_ready(log_ready[`BRN_LOG_SRC_INGRESS]),
      .m_log_data(log_data[`BRN_LOG_SRC_INGRESS*`BRN_LOG_W_ENTRY+:`BRN_LOG_W_ENTRY]),
      .log_drop_pulse(unit_drop_pulse[`BRN_LOG_SRC_INGRESS]),
      .init_done(ingress_init_done),
      .s_scrub_valid(scrub_req_valid[`BRN_MEM_INGRESS]),
      .s_scrub_ready(scrub_req_ready[`BRN_MEM_INGRESS]),
      .s_scrub_addr(scrub_req_addr),
      .scrub_rsp_valid(scrub_rsp_valid[`BRN_MEM_INGRESS]),
      .scrub_rsp_corrected(scrub_rsp_corrected[`BRN_MEM_INGRESS]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[`BRN_MEM_INGRESS]),
      .fn_corrected(mem_fn_corrected[`BRN_MEM_INGRESS*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .fn_uncorrectable(mem_fn_uncorrectable[`BRN_MEM_INGRESS*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .param_ue(ingress_param_ue)
  );

  brn_shaper u_shaper (
      .clk(clk),
      .rst_n(rst_n),
      .smp_valid(smp_valid),
      .smp_slot(smp_slot),
      .smp_value(smp_value),
      .smp_trigger(smp_trigger),
      .smp_tag(smp_tag),
      .cfg_wr_valid(cfg_wr_valid),
      .cfg_wr_ready(shaper_cfg_ready),
      .cfg_wr_bank(cfg_wr_bank),
      .cfg_wr_table(cfg_wr_table),
      .cfg_wr_addr(cfg_wr_addr),
      .cfg_wr_data(cfg_wr_data),
      .pk_valid(pk_valid),
      .pk_channel(pk_channel),
      .pk_tag(pk_tag),
      .pk_height(pk_height),
      .pk_pileup(pk_pileup),
      .pk_settle(pk_settle),
      .m_log_valid(log_valid[`BRN_LOG_SRC_SHAPER]),
      .m_log_ready(log_ready[`BRN_LOG_SRC_SHAPER]),
      .m_log_data(log_data[`BRN_LOG_SRC_SHAPER*`BRN_LOG_W_ENTRY+:`BRN_LOG_W_ENTRY]),
      .log_drop_pulse(unit_drop_pulse[`BRN_LOG_SRC_SHAPER]),
      .init_done(shaper_init_done),
      .s_scrub_valid(scrub_req_valid[`BRN_MEM_SHAPER]),
      .s_scrub_ready(scrub_req_ready[`BRN_MEM_SHAPER]),
      .s_scrub_addr(scrub_req_addr),
      .scrub_rsp_valid(scrub_rsp_valid[`BRN_MEM_SHAPER]),
      .scrub_rsp_corrected(scrub_rsp_corrected[`BRN_MEM_SHAPER]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[`BRN_MEM_SHAPER]),
      .fn_corrected(mem_fn_corrected[`BRN_MEM_SHAPER*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .fn_uncorrectable(mem_fn_uncorrectable[`BRN_MEM_SHAPER*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .param_ue(shaper_param_ue)
  );

  brn_coinc #(
      .INGRESS_LATENCY(INGRESS_LATENCY)
  ) u_coinc (
      .clk(clk),
      .rst_n(rst_n),
      .local_tick(local_tick),
      .bank_usable(bank_usable),
      .cfg_wr_valid(cfg_wr_valid),
      .cfg_wr_ready(coinc_cfg_ready),
      .cfg_wr_bank(cfg_wr_bank),
      .cfg_wr_table(cfg_wr_table),
      .cfg_wr_addr(cfg_wr_addr),
      .cfg_wr_data(cfg_wr_data),
      .trig_valid(trig_valid),
      .trig_slot(trig_slot),
      .trig_tag(trig_tag),
      .pk_valid(pk_valid),
      .pk_channel(pk_channel),
      .pk_tag(pk_tag),
      .pk_height(pk_height),
      .pk_pileup(pk_pileup),
      .pk_settle(pk_settle),
      .m_evt_valid(evt_valid),
      .m_evt_ready(evt_ready),
      .m_evt_data(evt_data),
      .m_fate_valid(coinc_fate_valid),
      .m_fate_ready(coinc_fate_ready),
      .m_fate_data(coinc_fate_data),
      .created_valid(created_valid),
      .created_parity(created_parity),
      .created_deadtime(created_deadtime),
      .holds_parity(holds_parity),
      .m_log_valid(log_valid[`BRN_LOG_SRC_COINC]),
      .m_log_ready(log_ready[`BRN_LOG_SRC_COINC]),
      .m_log_data(log_data[`BRN_LOG_SRC_COINC*`BRN_LOG_W_ENTRY+:`BRN_LOG_W_ENTRY]),
      .log_drop_pulse(unit_drop_pulse[`BRN_LOG_SRC_COINC]),
      .init_done(coinc_init_done),
      .s_scrub_valid(scrub_req_valid[`BRN_MEM_COINC]),
      .s_scrub_ready(scrub_req_ready[`BRN_MEM_COINC]),
      .s_scrub_addr(scrub_req_addr),
      .scrub_rsp_valid(scrub_rsp_valid[`BRN_MEM_COINC]),
      .scrub_rsp_corrected(scrub_rsp_corrected[`BRN_MEM_COINC]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[`BRN_MEM_COINC]),
      .fn_corrected(mem_fn_corrected[`BRN_MEM_COINC*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .fn_uncorrectable(mem_fn_uncorrectable[`BRN_MEM_COINC*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .param_ue(coinc_param_ue),
      .hk_snapshot_pulse(hk_snapshot_pulse),
      .slot_high_water(slot_high_water)
  );

  brn_feat u_feat (
      .clk_free(clk),
      .rst_n(rst_n),
      .gate_request(gate_request[`BRN_GATE_FEAT]),
      .init_done(feat_init_done),
      .busy(feat_busy),
      .s_evt_valid(evt_valid),
      .s_evt_ready(evt_ready),
      .s_evt_data(evt_data),
      .m_feat_valid(feat_valid),
      .m_feat_ready(feat_ready),
      .m_feat_data(feat_data),
      .m_feat_table_ue(feat_table_ue),
      .chan_active(chan_active),
      .cfg_wr_valid(cfg_wr_valid),
      .cfg_wr_ready(feat_cfg_ready),
      .cfg_wr_bank(cfg_wr_bank),
      .cfg_wr_table(cfg_wr_table),
      .cfg_wr_addr(cfg_wr_addr),
      .cfg_wr_data(cfg_wr_data),
      .s_scrub_valid(scrub_req_valid[`BRN_MEM_FEAT]),
      .s_scrub_ready(scrub_req_ready[`BRN_MEM_FEAT]),
      .s_scrub_addr(scrub_req_addr),
      .scrub_rsp_valid(scrub_rsp_valid[`BRN_MEM_FEAT]),
      .scrub_rsp_corrected(scrub_rsp_corrected[`BRN_MEM_FEAT]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[`BRN_MEM_FEAT]),
      .fn_corrected(mem_fn_corrected[`BRN_MEM_FEAT*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .fn_uncorrectable(mem_fn_uncorrectable[`BRN_MEM_FEAT*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .param_ue(feat_param_ue)
  );

  brn_bnn u_bnn (
      .clk_free(clk),
      .rst_n(rst_n),
      .gate_request(gate_request[`BRN_GATE_BNN]),
      .init_done(bnn_init_done),
      .busy(bnn_busy),
      .s_feat_valid(feat_valid),
      .s_feat_ready(feat_ready),
      .s_feat_data(feat_data),
      .s_feat_table_ue(feat_table_ue),
      .m_fate_valid(bnn_fate_valid),
      .m_fate_ready(bnn_fate_ready),
      .m_fate_data(bnn_fate_data),
      .m_cls_valid(cls_valid),
      .m_cls_ready(cls_ready),
      .m_cls_data(cls_data),
      .cfg_wr_valid(cfg_wr_valid),
      .cfg_wr_ready(bnn_cfg_ready),
      .cfg_wr_bank(cfg_wr_bank),
      .cfg_wr_table(cfg_wr_table),
      .cfg_wr_addr(cfg_wr_addr),
      .cfg_wr_data(cfg_wr_data),
      .bank_usable(bank_usable),
      .reload_req_valid(reload_req_valid),
      .reload_req_ready(reload_req_ready),
      .reload_req_bank(reload_req_bank),
      .reload_req_region(reload_req_region),
      .reload_done_valid(reload_done_valid),
      .reload_done_ok(reload_done_ok),
      .classifier_paused(classifier_paused),
      .m_log_valid(log_valid[`BRN_LOG_SRC_BNN]),
      .m_log_ready(log_ready[`BRN_LOG_SRC_BNN]),
      .m_log_data(log_data[`BRN_LOG_SRC_BNN*`BRN_LOG_W_ENTRY+:`BRN_LOG_W_ENTRY]),
      .log_drop_pulse(unit_drop_pulse[`BRN_LOG_SRC_BNN]),
      .weight_ue_pulse(weight_ue_pulse),
      .network_select(sram_select[`BRN_SELECT_NETWORK]),
      .queue_select(sram_select[`BRN_SELECT_QUEUE]),
      .param_ue(param_ue),
      .s_scrub_valid(scrub_req_valid[`BRN_MEM_QUEUE:`BRN_MEM_CLASSIFIER]),
      .s_scrub_ready(scrub_req_ready[`BRN_MEM_QUEUE:`BRN_MEM_CLASSIFIER]),
      .s_scrub_addr(scrub_req_addr),
      .scrub_rsp_valid(scrub_rsp_valid[`BRN_MEM_QUEUE:`BRN_MEM_CLASSIFIER]),
      .scrub_rsp_corrected(scrub_rsp_corrected[`BRN_MEM_QUEUE:`BRN_MEM_CLASSIFIER]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[`BRN_MEM_QUEUE:`BRN_MEM_CLASSIFIER]),
      .fn_corrected           (mem_fn_corrected[`BRN_MEM_QUEUE*`BRN_ERR_COUNT_W+`BRN_ERR_COUNT_W-1:`BRN_MEM_CLASSIFIER*`BRN_ERR_COUNT_W]),
      .fn_uncorrectable       (mem_fn_uncorrectable[`BRN_MEM_QUEUE*`BRN_ERR_COUNT_W+`BRN_ERR_COUNT_W-1:`BRN_MEM_CLASSIFIER*`BRN_ERR_COUNT_W]),
      .hk_snapshot_pulse(hk_snapshot_pulse),
      .queue_high_water(queue_high_water),
      .m_anom_start_valid(anom_start_valid),
      .m_anom_start_ready(anom_start_ready),
      .m_anom_start_data(anom_start_data),
      .s_anom_result_valid(anom_result_valid),
      .s_anom_result_ready(anom_result_ready),
      .s_anom_result_data(anom_result_data),
      .anom_cancel_valid(anom_cancel_valid),
      .anom_cancel_pass(anom_cancel_pass),
      .anom_ue_valid(anom_ue_valid),
      .anom_ue_from_pass(anom_ue_from_pass),
      .anom_ue_bank(anom_ue_bank),
      .anom_ue_row(anom_ue_row),
      .anom_recover_pulse(anom_recover_pulse)
  );

  brn_anom u_anom (
      .clk_free(clk),
      .rst_n(rst_n),
      .gate_request(gate_request[`BRN_GATE_ANOM]),
      .init_done(anom_init_done),
      .busy(anom_busy),
      .s_start_valid(anom_start_valid),
      .s_start_ready(anom_start_ready),
      .s_start_data(anom_start_data),
      .m_result_valid(anom_result_valid),
      .m_result_ready(anom_result_ready),
      .m_result_data(anom_result_data),
      .cancel_valid(anom_cancel_valid),
      .cancel_pass(anom_cancel_pass),
      .ue_valid(anom_ue_valid),
      .ue_from_pass(anom_ue_from_pass),
      .ue_bank(anom_ue_bank),
      .ue_row(anom_ue_row),
      .recover_pulse(anom_recover_pulse),
      .cfg_wr_valid(cfg_wr_valid),
      .cfg_wr_ready(anom_cfg_ready),
      .cfg_wr_bank(cfg_wr_bank),
      .cfg_wr_table(cfg_wr_table),
      .cfg_wr_addr(cfg_wr_addr),
      .cfg_wr_data(cfg_wr_data),
      .s_scrub_valid(scrub_req_valid[`BRN_MEM_ANOMALY]),
      .s_scrub_ready(scrub_req_ready[`BRN_MEM_ANOMALY]),
      .s_scrub_addr(scrub_req_addr),
      .scrub_rsp_valid(scrub_rsp_valid[`BRN_MEM_ANOMALY]),
      .scrub_rsp_corrected(scrub_rsp_corrected[`BRN_MEM_ANOMALY]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[`BRN_MEM_ANOMALY]),
      .fn_corrected(mem_fn_corrected[`BRN_MEM_ANOMALY*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .fn_uncorrectable(mem_fn_uncorrectable[`BRN_MEM_ANOMALY*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .sram_select(sram_select[`BRN_SELECT_ANOMALY])
  );

  brn_hist u_hist (
      .clk_free(clk),
      .rst_n(rst_n),
      .gate_request(gate_request[`BRN_GATE_HIST]),
      .init_done(hist_init_done),
      .busy(hist_busy),
      .boundary_pulse(boundary_pulse),
      .cur_parity(cur_parity),
      .trig_valid(trig_valid),
      .trig_slot(trig_slot),
      .trig_tag(trig_tag),
      .created_valid(created_valid),
      .created_parity(created_parity),
      .created_deadtime(created_deadtime),
      .holds_parity(holds_parity),
      .s_coinc_fate_valid(coinc_fate_valid),
      .s_coinc_fate_ready(coinc_fate_ready),
      .s_coinc_fate_data(coinc_fate_data),
      .s_bnn_fate_valid(bnn_fate_valid),
      .s_bnn_fate_ready(bnn_fate_ready),
      .s_bnn_fate_data(bnn_fate_data),
      .classifier_paused(classifier_paused),
      .half_free(half_free),
      .half_closed_valid(half_closed_valid),
      .half_closed_parity(half_closed_parity),
      .m_half_valid(half_valid),
      .m_half_ready(half_ready),
      .m_half_parity(half_parity),
      .m_half_flush(half_flush),
      .m_cnt_valid(cnt_valid),
      .m_cnt_ready(cnt_ready),
      .m_cnt_data(cnt_data),
      .m_cnt_last(cnt_last),
      .m_cnt_invalid(cnt_invalid),
      .s_scrub_valid(scrub_req_valid[`BRN_MEM_COUNTERS]),
      .s_scrub_ready(scrub_req_ready[`BRN_MEM_COUNTERS]),
      .s_scrub_addr(scrub_req_addr),
      .scrub_rsp_valid(scrub_rsp_valid[`BRN_MEM_COUNTERS]),
      .scrub_rsp_addr(hist_scrub_rsp_addr),
      .scrub_rsp_corrected(scrub_rsp_corrected[`BRN_MEM_COUNTERS]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[`BRN_MEM_COUNTERS]),
      .fn_corrected(mem_fn_corrected[`BRN_MEM_COUNTERS*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .fn_uncorrectable(mem_fn_uncorrectable[`BRN_MEM_COUNTERS*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .m_log_valid(log_valid[`BRN_LOG_SRC_HIST]),
      .m_log_ready(log_ready[`BRN_LOG_SRC_HIST]),
      .m_log_data(log_data[`BRN_LOG_SRC_HIST*`BRN_LOG_W_ENTRY+:`BRN_LOG_W_ENTRY]),
      .log_drop_pulse(unit_drop_pulse[`BRN_LOG_SRC_HIST]),
      .sram_select(sram_select[`BRN_SELECT_COUNTERS]),
      .raw_cnt_valid(raw_cnt_valid),
      .raw_cnt_parity(raw_cnt_parity),
      .raw_cnt_sent(raw_cnt_sent),
      .raw_holds_parity(raw_holds_parity)
  );

  brn_tlm u_tlm (
      .clk_free(clk),
      .rst_n(rst_n),
      .gate_request(gate_request[`BRN_GATE_TLM]),
      .init_done(tlm_init_done),
      .busy(tlm_busy),
      .mission_time(mission_time),
      .log_en(log_en),
      .local_tick(local_tick),
      .raw_en(raw_en),
      .raw_rate(raw_rate),
      .raw_burst(raw_burst),
      .bank_records(bank_records),
      .raw_cnt_valid(raw_cnt_valid),
      .raw_cnt_parity(raw_cnt_parity),
      .raw_cnt_sent(raw_cnt_sent),
      .raw_holds_parity(raw_holds_parity),
      .hk_due(hk_due),
      .hk_data(hk_data),
      .hk_snapshot_pulse(hk_snapshot_pulse),
      .hk_skip_pulse(hk_skip_pulse),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .s_half_valid(half_valid),
      .s_half_ready(half_ready),
      .s_half_parity(half_parity),
      .s_half_flush(half_flush),
      .s_cnt_valid(cnt_valid),
      .s_cnt_ready(cnt_ready),
      .s_cnt_data(cnt_data),
      .s_cnt_last(cnt_last),
      .s_cnt_invalid(cnt_invalid),
      .hdr_parity(hdr_parity),
      .hdr_record(hdr_record),
      .hdr_chan_mask(hdr_chan_mask),
      .s_cls_valid(cls_valid),
      .s_cls_ready(cls_ready),
      .s_cls_data(cls_data),
      .s_log_valid(log_valid),
      .s_log_ready(log_ready),
      .s_log_data(log_data),
      .log_drop_pulse(tlm_drop_pulse),
      .hist_sent(hist_sent),
      .cfg_wr_valid(cfg_wr_valid),
      .cfg_wr_bank(cfg_wr_bank),
      .cfg_wr_table(cfg_wr_table),
      .cfg_wr_addr(cfg_wr_addr),
      .cfg_wr_data(cfg_wr_data),
      .cfg_wr_ready(tlm_cfg_ready),
      .s_scrub_valid(scrub_req_valid[`BRN_MEM_PRESCALE]),
      .s_scrub_ready(scrub_req_ready[`BRN_MEM_PRESCALE]),
      .s_scrub_addr(scrub_req_addr),
      .scrub_rsp_valid(scrub_rsp_valid[`BRN_MEM_PRESCALE]),
      .scrub_rsp_corrected(scrub_rsp_corrected[`BRN_MEM_PRESCALE]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[`BRN_MEM_PRESCALE]),
      .fn_corrected(mem_fn_corrected[`BRN_ERR_COUNT_W*`BRN_MEM_PRESCALE+:`BRN_ERR_COUNT_W]),
      .fn_uncorrectable(mem_fn_uncorrectable[`BRN_ERR_COUNT_W*`BRN_MEM_PRESCALE+:`BRN_ERR_COUNT_W]),
      .param_ue(tlm_param_ue)
  );

  brn_cfg u_cfg (
      .clk_free(clk),
      .tick_en(gate_request[`BRN_GATE_CFG]),
      .rst_n(rst_n),
      .init_done(init_done),
      .busy(cfg_gate_busy),
      .cfg_busy(cfg_busy),
      .spi_div(spi_div),
      .flash_timeout(flash_timeout),
      .cur_bank(cur_bank),
      .cur_parity(cur_parity),
      .boundary_pulse(boundary_pulse),
      .half_closed_valid(half_closed_valid),
      .half_closed_parity(half_closed_parity),
      .spi_sclk(spi_sclk),
      .spi_cs_n(spi_cs_n),
      .spi_mosi(spi_mosi),
      .spi_miso(spi_miso),
      .cfg_wr_valid(cfg_wr_valid),
      .cfg_wr_ready(cfg_wr_ready),
      .cfg_wr_bank(cfg_wr_bank),
      .cfg_wr_table(cfg_wr_table),
      .cfg_wr_addr(cfg_wr_addr),
      .cfg_wr_data(cfg_wr_data),
      .rec_wr_valid(rec_wr_valid),
      .rec_wr_bank(rec_wr_bank),
      .rec_wr_source(rec_wr_source),
      .rec_wr_version(rec_wr_version),
      .rec_wr_intact(rec_wr_intact),
      .rec_wr_bad(rec_wr_bad),
      .activate_valid(activate_valid),
      .activate_ready(activate_ready),
      .activate_bank(activate_bank),
      .activate_safe(activate_safe),
      .swap_set_valid(swap_set_valid),
      .swap_clear_valid(swap_clear_valid),
      .reboot_req(reboot_req),
      .boot_status(boot_status),
      .boot_done_pulse(boot_done_pulse),
      .reload_req_valid(reload_req_valid),
      .reload_req_ready(reload_req_ready),
      .reload_req_bank(reload_req_bank),
      .reload_req_region(reload_req_region),
      .reload_done_valid(reload_done_valid),
      .reload_done_ok(reload_done_ok),
      .upl_cmd_valid(upl_cmd_valid),
      .upl_cmd_op(upl_cmd_op),
      .upl_cmd_value(upl_cmd_value),
      .upl_cmd_accept(upl_cmd_accept),
      .pb_req_valid(pb_req_valid),
      .pb_req_ready(pb_req_ready),
      .pb_req_we(pb_req_we),
      .pb_req_addr(pb_req_addr),
      .pb_req_wdata(pb_req_wdata),
      .pb_rsp_valid(pb_rsp_valid),
      .pb_rsp_data(pb_rsp_data),
      .upload_status(upload_status),
      .flash_crc(flash_crc),
      .upload_busy(upload_busy),
      .upload_done_pulse(upload_done_pulse),
      .s_scrub_valid(scrub_req_valid[`BRN_MEM_CFG]),
      .s_scrub_ready(scrub_req_ready[`BRN_MEM_CFG]),
      .s_scrub_addr(scrub_req_addr),
      .scrub_rsp_valid(scrub_rsp_valid[`BRN_MEM_CFG]),
      .scrub_rsp_corrected(scrub_rsp_corrected[`BRN_MEM_CFG]),
      .scrub_rsp_uncorrectable(scrub_rsp_uncorrectable[`BRN_MEM_CFG]),
      .fn_corrected(mem_fn_corrected[`BRN_MEM_CFG*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .fn_uncorrectable(mem_fn_uncorrectable[`BRN_MEM_CFG*`BRN_ERR_COUNT_W+:`BRN_ERR_COUNT_W]),
      .m_log_valid(log_valid[`BRN_LOG_SRC_CFG]),
      .m_log_ready(log_ready[`BRN_LOG_SRC_CFG]),
      .m_log_data(log_data[`BRN_LOG_SRC_CFG*`BRN_LOG_W_ENTRY+:`BRN_LOG_W_ENTRY]),
      .log_drop_pulse(unit_drop_pulse[`BRN_LOG_SRC_CFG])
  );

  brn_sel u_sel (
      .clk             (clk),
      .rst_n           (rst_n),
      .sense_data      (sense_data),
      .sense_rail      (sense_rail),
      .sense_strobe    (sense_strobe),
      .second_tick     (second_tick),
      .rail_en_req     (rail_en_req),
      .chan_en_req     (chan_en_req),
      .rail_delta      (rail_delta),
      .rail_on_step    (rail_on_step),
      .rail_chmask     (rail_chmask),
      .chan_step       (chan_step),
      .rail_tol        (rail_tol),
      .rail_holdoff_ms (rail_holdoff_ms),
      .rail_settle     (rail_settle),
      .rail_mask_time  (rail_mask_time),
      .rail_window     (rail_window),
      .rail_base_shift (rail_base_shift),
      .cmd_clear_valid (cmd_clear_valid),
      .cmd_notice_valid(cmd_notice_valid),
      .cmd_rail        (cmd_rail),
      .cmd_value       (cmd_value),
      .rail_en         (rail_en),
      .chan_en         (chan_en),
      .latchup_mask    (latchup_mask),
      .rail_status     (rail_status),
      .rail_dead_pulse (rail_dead_pulse),
      .m_log_valid     (log_valid[`BRN_LOG_SRC_SEL]),
      .m_log_ready     (log_ready[`BRN_LOG_SRC_SEL]),
      .m_log_data      (log_data[`BRN_LOG_SRC_SEL*`BRN_LOG_W_ENTRY+:`BRN_LOG_W_ENTRY]),
      .log_drop_pulse  (unit_drop_pulse[`BRN_LOG_SRC_SEL]),
      .rail_current    (rail_current),
      .rail_baseline   (rail_baseline),
      .rail_trips      (rail_trips)
  );

endmodule
