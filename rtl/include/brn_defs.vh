// ============================================================================
// brn_defs.vh : shared widths, fields and codes of Beroun-BNN
// ============================================================================
`ifndef BRN_DEFS_VH
`define BRN_DEFS_VH

// The formatter would undo the column alignment of the values
// verilog_format: off

// ---- Clock and timebases ---------------------------------------------------
`define BRN_TICKS_PER_SECOND     32'd64000000
`define BRN_TICK_W               32
`define BRN_MTIME_W              64
`define BRN_PERIOD_NUM_W         32
`define BRN_SECONDS_W            8

// ---- Channels, streams and layers ------------------------------------------
`define BRN_NUM_CHANNELS         16
`define BRN_CHANNEL_W            4
`define BRN_NUM_LANES            4
`define BRN_LANE_W               2
`define BRN_SAMPLE_W             14
`define BRN_NUM_LAYERS           6
`define BRN_LAYER_F1             3'd0
`define BRN_LAYER_F2             3'd1
`define BRN_LAYER_B1             3'd2
`define BRN_LAYER_B2             3'd3
`define BRN_LAYER_AC1            3'd4
`define BRN_LAYER_AC2            3'd5
`define BRN_NUM_RAILS            4
`define BRN_RAIL_W               2
`define BRN_SENSE_W              12

// ---- Event tags -------------------------------------------------------------
// A tag travels with every channel trigger and event: {bank, parity, time}.
`define BRN_TAG_W                34
`define BRN_TAG_TIME             31:0
`define BRN_TAG_PARITY           32
`define BRN_TAG_BANK             33

// ---- Shaper results and event fields ----------------------------------------
`define BRN_HEIGHT_W             16
`define BRN_PATTERN_W            6
`define BRN_EVENT_W              (`BRN_TAG_W + `BRN_NUM_CHANNELS + `BRN_PATTERN_W + `BRN_NUM_CHANNELS * `BRN_HEIGHT_W + 1)
`define BRN_ENERGY_W             19
`define BRN_LOG_W                9
`define BRN_NUM_ENERGIES         6
`define BRN_THERMO_LEVELS        19
`define BRN_FEATURE_W            128
`define BRN_RAW_W                (32 + `BRN_NUM_CHANNELS + `BRN_PATTERN_W + `BRN_NUM_ENERGIES * `BRN_LOG_W + `BRN_NUM_CHANNELS * `BRN_HEIGHT_W)
`define BRN_FEAT_LINK_W          (`BRN_NUM_CHANNELS + `BRN_RAW_W + `BRN_FEATURE_W + `BRN_TAG_W)
`define BRN_CLS_LINK_W           (1 + `BRN_ANOM_SCORE_W + `BRN_RAW_W + 2 * `BRN_SCORE_W + `BRN_CLASS_W + 1 + `BRN_TAG_W)
`define BRN_PERIOD_RECORD_W      224
`define BRN_GUARD_TICKS          32'd4112
`define BRN_CLOSE_TIMEOUT        32'd1048576

// ---- Rule table actions ------------------------------------------------------
`define BRN_RULE_W               2
`define BRN_RULE_NONE            2'd0
`define BRN_RULE_CLASSIFY        2'd1
`define BRN_RULE_VETO            2'd2

// ---- Network ------------------------------------------------------------------
`define BRN_NUM_CLASSES          32
`define BRN_CLASS_W              5
`define BRN_ROW_W                512
`define BRN_ROW_BYTES            72
`define BRN_NET_ROWS             136
`define BRN_NET_ROW_ADDR_W       9
`define BRN_L1_FIRST_ROW         8'd0
`define BRN_L2_FIRST_ROW         8'd64
`define BRN_L3_FIRST_ROW         8'd128
`define BRN_THRESH_W             16
`define BRN_SCORE_W              18

// ---- Anomaly network ----------------------------------------------------------
`define BRN_ANOM_HIDDEN          32
`define BRN_ANOM_ROWS            64
`define BRN_ANOM_ENC_ROWS        32
`define BRN_ANOM_ROW_ADDR_W      7
`define BRN_ANOM_ROW_BYTES       24
`define BRN_ANOM_WORD_W          209
`define BRN_ANOM_SCORE_W         8
`define BRN_ANOM_THRESH_W        8
`define BRN_ANOM_PASS_W          3
`define BRN_ANOM_START_W         (`BRN_ANOM_THRESH_W + `BRN_ANOM_PASS_W + 1 + 2 * `BRN_FEATURE_W)
`define BRN_ANOM_RESULT_W        (2 + `BRN_ANOM_SCORE_W + `BRN_ANOM_PASS_W)
`define BRN_ANOM_HOLD_TICKS      256

// ---- Histogram counters of one half -------------------------------------------
`define BRN_COUNTER_W            32
`define BRN_COUNTER_IDX_W        6
`define BRN_NUM_COUNTERS         64
`define BRN_CNT_CLASS0           6'd0
`define BRN_CNT_VETO             6'd32
`define BRN_CNT_PILEUP           6'd33
`define BRN_CNT_AMBIGUOUS        6'd34
`define BRN_CNT_DEADTIME         6'd35
`define BRN_CNT_RELOAD           6'd36
`define BRN_CNT_TRIGGER          6'd37
`define BRN_CNT_SINGLES0         6'd38
`define BRN_CNT_NOCOINC          6'd54
`define BRN_CNT_RAW_SENT         6'd55
`define BRN_CNT_RAW_DROPPED      6'd56
`define BRN_CNT_FLUSHED          6'd57
`define BRN_CNT_ANOMALOUS        6'd58

// ---- Fate message: {parity, counter index} --------------------------------
// The classifier's fates carry the anomalous flag above it.
`define BRN_FATE_W               7
`define BRN_BNN_FATE_W           8
`define BRN_FATE_ANOMALOUS       7

// ---- Configuration write bus ------------------------------------------------
`define BRN_CFG_TABLE_W          4
`define BRN_CFG_ADDR_W           13
`define BRN_CFG_DATA_W           32
`define BRN_TABLE_INGRESS        4'd0
`define BRN_TABLE_SHAPER         4'd1
`define BRN_TABLE_WINDOW         4'd2
`define BRN_TABLE_RULE           4'd3
`define BRN_TABLE_GAIN           4'd4
`define BRN_TABLE_THERMO         4'd5
`define BRN_TABLE_CLASSIFIER     4'd6
`define BRN_TABLE_PRESCALE       4'd7
`define BRN_TABLE_NETWORK        4'd8
`define BRN_TABLE_ANOMALY        4'd9

// ---- Bank records -------------------------------------------------------------
`define BRN_SOURCE_W             2
`define BRN_SOURCE_NONE          2'd0
`define BRN_SOURCE_A             2'd1
`define BRN_SOURCE_B             2'd2
`define BRN_SOURCE_SAFE          2'd3
`define BRN_VERSION_W            16
`define BRN_RECORD_W             (`BRN_SOURCE_W + `BRN_VERSION_W + 2)
`define BRN_RECORD_VERSION       `BRN_SOURCE_W
`define BRN_RECORD_INTACT        (`BRN_SOURCE_W + `BRN_VERSION_W)
`define BRN_RECORD_BAD           (`BRN_SOURCE_W + `BRN_VERSION_W + 1)

// ---- Configuration image ----------------------------------------------------
`define BRN_IMAGE_MAGIC          32'h4E4E5242
`define BRN_IMAGE_FORMAT         16'd2
`define BRN_IMAGE_A_ADDR         24'h000000
`define BRN_IMAGE_B_ADDR         24'h010000
`define BRN_HEADER_BYTES         16
`define BRN_PARAM_WORDS          160
`define BRN_PARAM_BYTES          (4 * `BRN_PARAM_WORDS)
`define BRN_NETWORK_BYTES        (`BRN_NET_ROWS * `BRN_ROW_BYTES)
`define BRN_ANOM_BYTES           (`BRN_ANOM_ROWS * `BRN_ANOM_ROW_BYTES)
`define BRN_NUM_REGIONS          26
`define BRN_ANOM_FIRST_REGION    18
`define BRN_REGION_ROWS          8
`define BRN_REGION_TABLE_BYTES   (4 * `BRN_NUM_REGIONS)
`define BRN_IMAGE_BYTES          (`BRN_HEADER_BYTES + `BRN_PARAM_BYTES + `BRN_NETWORK_BYTES + `BRN_ANOM_BYTES + `BRN_REGION_TABLE_BYTES + 4)

// ---- SPI flash commands -----------------------------------------------------
`define BRN_SPI_READ             8'h03
`define BRN_SPI_READ_STATUS      8'h05
`define BRN_SPI_WRITE_ENABLE     8'h06
`define BRN_SPI_PAGE_PROGRAM     8'h02
`define BRN_SPI_SECTOR_ERASE     8'h20
`define BRN_SPI_BLOCK_ERASE      8'hD8
`define BRN_SPI_SLOT_B_PREFIX    8'h01

// ---- Reset values of SPI_DIV and FLASH_TIMEOUT ------------------------------
`define BRN_SPI_DIV_RESET        4'd1
`define BRN_FLASH_TIMEOUT_RESET  16'd512

// ---- Uploads ------------------------------------------------------------------
`define BRN_OP_ERASE             8'h20
`define BRN_OP_PROGRAM           8'h21
`define BRN_OP_STAGE             8'h22
`define BRN_OP_FLASH_CRC         8'h23
`define BRN_UPL_CMD_NONE         3'd0
`define BRN_UPL_CMD_ERASE        3'd1
`define BRN_UPL_CMD_PROGRAM      3'd2
`define BRN_UPL_CMD_STAGE        3'd3
`define BRN_UPL_CMD_CRC          3'd4
`define BRN_UPL_RESULT_RUNNING   3'd0
`define BRN_UPL_RESULT_GOOD      3'd1
`define BRN_UPL_RESULT_TIMEOUT   3'd5
`define BRN_UPL_RESULT_PB_UE     3'd6
`define BRN_UPL_RESULT_ABORTED   3'd7
`define BRN_UPL_STATUS_W         32
`define BRN_UPL_ST_COMMAND       2:0
`define BRN_UPL_ST_BUSY          3
`define BRN_UPL_ST_RESULT        6:4
`define BRN_UPL_ST_VALUE         31:16
`define BRN_PB_WORDS             64
`define BRN_PB_ADDR_W            6
`define BRN_SECTORS_A            16
`define BRN_PAGES_A              256

// ---- Event log -------------------------------------------------------------
`define BRN_LOG_CODE_W           8
`define BRN_LOG_ARG_W            24
`define BRN_LOG_W_ENTRY          (`BRN_LOG_CODE_W + `BRN_LOG_ARG_W)
`define BRN_NUM_LOG_SOURCES      9
`define BRN_LOG_SRC_SYS          0
`define BRN_LOG_SRC_CFG          1
`define BRN_LOG_SRC_SEL          2
`define BRN_LOG_SRC_HIST         3
`define BRN_LOG_SRC_BNN          4
`define BRN_LOG_SRC_INGRESS      5
`define BRN_LOG_SRC_SHAPER       6
`define BRN_LOG_SRC_COINC        7
`define BRN_LOG_SRC_SCRUB        8
`define BRN_EV_PPS_JUMP          8'h01
`define BRN_EV_TIME_LOADED       8'h02
`define BRN_EV_WATCHDOG          8'h03
`define BRN_EV_BOUNDARY_DEFER    8'h04
`define BRN_EV_FSM_RECOVER       8'h05
`define BRN_EV_BOOT_GOOD         8'h10
`define BRN_EV_IMAGE_BAD         8'h11
`define BRN_EV_SAFE_MODE         8'h12
`define BRN_EV_FLASH_TIMEOUT     8'h13
`define BRN_EV_ACTIVATE          8'h14
`define BRN_EV_SWAP_CANCELLED    8'h15
`define BRN_EV_UPLOAD_DONE       8'h16
`define BRN_EV_RAIL_TRIP         8'h20
`define BRN_EV_RAIL_REPOWER      8'h21
`define BRN_EV_RAIL_PERM_OFF     8'h22
`define BRN_EV_RAIL_CLEARED      8'h23
`define BRN_EV_ACQUIRE_FAIL      8'h24
`define BRN_EV_COUNTER_UE        8'h30
`define BRN_EV_CLOSE_FLUSH       8'h31
`define BRN_EV_WEIGHT_UE         8'h40
`define BRN_EV_TABLE_UE          8'h41
`define BRN_EV_QUEUE_UE          8'h42
`define BRN_EV_ANOM_MISSED       8'h43
`define BRN_EV_SCRUB_CE          8'h50
`define BRN_EV_SCRUB_UE          8'h51
`define BRN_EV_SCRUB_SLOW        8'h52
`define BRN_EV_LOG_OVERFLOW      8'hFF

// ---- Packets ------------------------------------------------------------------
`define BRN_PKT_HIST             8'd1
`define BRN_PKT_RAW              8'd2
`define BRN_PKT_HOUSEKEEPING     8'd3
`define BRN_PKT_LOG              8'd4
`define BRN_PKT_FORMAT           8'd1
`define BRN_HIST_PAYLOAD_WORDS   16'd74
`define BRN_HIST_HEADER_WORDS    10

`define BRN_RAW_PAYLOAD_WORDS    16'd19
`define BRN_HK_PAYLOAD_WORDS     16'd42
`define BRN_HK_DATA_W            (32 * 42)
`define BRN_RAW_TOKEN            34'd64000000
`define BRN_RAW_RATE_RESET       10
`define BRN_RAW_BURST_RESET      16
`define BRN_RAW_BUFFER_DEPTH     2
`define BRN_RAW_DEPTH_W          2
`define BRN_RAW_HEIGHT_LSB       108
`define BRN_RAW_ENTRY_W          (`BRN_RAW_W + 2 * `BRN_SCORE_W + `BRN_CLASS_W + 3 + 18 + `BRN_MTIME_W + 1 + `BRN_ANOM_SCORE_W)
`define BRN_BANK_RECORD_W        20

// ---- Clock-gated units ----------------------------------------------------
`define BRN_NUM_GATES            6
`define BRN_GATE_FEAT            0
`define BRN_GATE_BNN             1
`define BRN_GATE_HIST            2
`define BRN_GATE_TLM             3
`define BRN_GATE_CFG             4
`define BRN_GATE_ANOM            5
`define BRN_NUM_SELECTS          4
`define BRN_SELECT_NETWORK       0
`define BRN_SELECT_QUEUE         1
`define BRN_SELECT_COUNTERS      2
`define BRN_SELECT_ANOMALY       3

// ---- Memory kinds and scrub clients -------------------------------------------
`define BRN_NUM_MEM_KINDS        11
`define BRN_MEM_KIND_W           4
`define BRN_MEM_INGRESS          0
`define BRN_MEM_SHAPER           1
`define BRN_MEM_COINC            2
`define BRN_MEM_FEAT             3
`define BRN_MEM_CLASSIFIER       4
`define BRN_MEM_NETWORK          5
`define BRN_MEM_QUEUE            6
`define BRN_MEM_COUNTERS         7
`define BRN_MEM_PRESCALE         8
`define BRN_MEM_CFG              9
`define BRN_MEM_ANOMALY          10
`define BRN_SCRUB_ADDR_W         12
`define BRN_ERR_COUNT_W          3
`define BRN_SCRUB_MAX_WAIT       16
`define BRN_SCRUB_WORDS_INGRESS  64
`define BRN_SCRUB_WORDS_SHAPER   32
`define BRN_SCRUB_WORDS_COINC    24
`define BRN_SCRUB_WORDS_FEAT     160
`define BRN_SCRUB_WORDS_CLASSIFIER 2
`define BRN_SCRUB_WORDS_NETWORK  512
`define BRN_SCRUB_WORDS_QUEUE    48
`define BRN_SCRUB_WORDS_COUNTERS 128
`define BRN_SCRUB_WORDS_PRESCALE 64
`define BRN_SCRUB_WORDS_CFG      82
`define BRN_SCRUB_WORDS_ANOMALY  128
`define BRN_SCRUB_PERIOD_W       6
`define BRN_SCRUB_PERIOD_SHIFT   16
`define BRN_SCRUB_PERIOD_MIN     1
`define BRN_SCRUB_PERIOD_MAX     40
`define BRN_SCRUB_PERIOD_RESET   32
`define BRN_SCRUB_SLOW_TICKS     3200000
`define BRN_SCRUB_TAKE_LIMIT     64
`define BRN_SCRUB_RSP_MIN        2
`define BRN_SCRUB_RSP_MAX        8

// ---- SECDED codeword width for up to 247 data bits ------------------------------
`define BRN_ECC_W(w) ((w) + 1 + (((w) <= 1) ? 2 : ((w) <= 4) ? 3 : ((w) <= 11) ? 4 : ((w) <= 26) ? 5 : ((w) <= 57) ? 6 : ((w) <= 120) ? 7 : 8))

// verilog_format: on

`endif
