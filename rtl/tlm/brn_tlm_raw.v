// ============================================================================
// brn_tlm_raw.v : raw-event prescale, token bucket and raw buffer
// ============================================================================

`include "brn_defs.vh"

module brn_tlm_raw (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            init_done,
    input  wire [        `BRN_MTIME_W-1:0] mission_time,
    input  wire [         `BRN_TICK_W-1:0] local_tick,
    input  wire                            raw_en,
    input  wire [                    15:0] raw_rate,
    input  wire [                     7:0] raw_burst,
    input  wire [2*`BRN_BANK_RECORD_W-1:0] bank_records,
    input  wire                            s_cls_valid,
    output wire                            s_cls_ready,
    input  wire [     `BRN_CLS_LINK_W-1:0] s_cls_data,
    output wire                            table_rd_valid,
    output wire [                     5:0] table_rd_addr,
    input  wire                            table_rsp_valid,
    input  wire [                    31:0] table_rsp_data,
    input  wire                            table_rsp_uncorrectable,
    output wire                            raw_cnt_valid,
    output wire                            raw_cnt_parity,
    output wire                            raw_cnt_sent,
    output wire [                     1:0] raw_holds_parity,
    output wire                            entry_valid,
    input  wire                            entry_pop,
    output wire [    `BRN_RAW_ENTRY_W-1:0] entry_data,
    output wire                            busy
);

  localparam TAG_W = `BRN_TAG_W;
  localparam RAW_W = `BRN_RAW_W;
  localparam SCORE_W = `BRN_SCORE_W;
  localparam CLASS_W = `BRN_CLASS_W;
  localparam ENTRY_W = `BRN_RAW_ENTRY_W;
  localparam PRESCALE_W = 16;
  localparam NUM_COUNTS = `BRN_NUM_CLASSES + 1;
  localparam LEVEL_W = 34;
  localparam CREDIT_W = 47;
  localparam [LEVEL_W-1:0] TOKEN = `BRN_RAW_TOKEN;
  localparam [4:0] AMBIGUOUS_WORD = 5'd16;

  // ---- Class record fields ---------------------------------------------------------

  localparam AMBIGUOUS_BIT = TAG_W;
  localparam CLASS_LSB = TAG_W + 1;
  localparam WIN_LSB = CLASS_LSB + CLASS_W;
  localparam RUN_LSB = WIN_LSB + SCORE_W;
  localparam RAW_LSB = RUN_LSB + SCORE_W;

  // ---- Steps -------------------------------------------------------------------------

  localparam STEP_W = 3;
  localparam [STEP_W-1:0] STEP_IDLE = 3'd0;
  localparam [STEP_W-1:0] STEP_READ = 3'd1;
  localparam [STEP_W-1:0] STEP_WAIT = 3'd2;
  localparam [STEP_W-1:0] STEP_PRESCALE = 3'd3;
  localparam [STEP_W-1:0] STEP_CREDIT = 3'd4;
  localparam [STEP_W-1:0] STEP_LEVEL = 3'd5;
  localparam [STEP_W-1:0] STEP_DECIDE = 3'd6;

  reg  [         STEP_W-1:0] step_reg;
  reg  [`BRN_CLS_LINK_W-1:0] record_reg;
  reg  [   `BRN_MTIME_W-1:0] time_reg;
  reg  [    `BRN_TICK_W-1:0] tick_reg;
  reg  [               15:0] rate_reg;
  reg  [                7:0] burst_reg;
  reg  [               17:0] image_reg;
  reg  [   `BRN_MTIME_W-1:0] trigger_time_reg;
  reg                        selected_reg;
  reg  [               30:0] elapsed_reg;
  reg                        move_last_reg;
  reg  [       CREDIT_W-1:0] credit_reg;
  reg  [        LEVEL_W-1:0] cap_reg;
  reg  [        LEVEL_W-1:0] sum_reg;

  reg  [        LEVEL_W-1:0] level_reg;
  reg  [    `BRN_TICK_W-1:0] last_reg;
  reg                        fresh_reg;
  reg  [     PRESCALE_W-1:0] count_reg                                    [0:NUM_COUNTS-1];

  wire [          TAG_W-1:0] tag = record_reg[TAG_W-1:0];
  wire                       bank = tag[`BRN_TAG_BANK];
  wire                       parity = tag[`BRN_TAG_PARITY];
  wire [    `BRN_TICK_W-1:0] trigger_tick = tag[`BRN_TAG_TIME];
  wire                       ambiguous = record_reg[AMBIGUOUS_BIT];
  wire [        CLASS_W-1:0] class_index = record_reg[CLASS_LSB+:CLASS_W];
  wire [          RAW_W-1:0] raw = record_reg[RAW_LSB+:RAW_W];

  wire                       take = s_cls_valid && s_cls_ready;
  wire                       room;

  assign s_cls_ready = init_done && (step_reg == STEP_IDLE);

  // ---- Take ------------------------------------------------------------------------

  wire take_bank = s_cls_data[`BRN_TAG_BANK];
  wire [`BRN_BANK_RECORD_W-1:0] take_record = take_bank ?
      bank_records[`BRN_BANK_RECORD_W+:`BRN_BANK_RECORD_W] :
      bank_records[0+:`BRN_BANK_RECORD_W];

  always @(posedge clk) begin
    if (take) begin
      record_reg <= s_cls_data;
      time_reg   <= mission_time;
      tick_reg   <= local_tick;
      rate_reg   <= raw_rate;
      burst_reg  <= raw_burst;
      image_reg  <= {take_record[19:4], take_record[1:0]};
    end
  end

  // The intact and bad flags of the record are not sent
  wire unused_record_flags = ^take_record[3:2];

  // ---- Prescale read -----------------------------------------------------------------

  assign table_rd_valid = step_reg == STEP_READ;
  assign table_rd_addr  = {bank, ambiguous ? AMBIGUOUS_WORD : {1'b0, class_index[CLASS_W-1:1]}};

  always @(posedge clk) begin
    if (step_reg == STEP_READ) trigger_time_reg <= time_reg - {32'd0, tick_reg - trigger_tick};
  end

  // An uncorrectable word reads as prescale 0, so the event is not selected.
  wire [PRESCALE_W-1:0] prescale = table_rsp_uncorrectable ? {PRESCALE_W{1'b0}} :
      (ambiguous || !class_index[0]) ? table_rsp_data[15:0] : table_rsp_data[31:16];
  wire [5:0] count_index = ambiguous ? `BRN_NUM_CLASSES : {1'b0, class_index};
  wire [PRESCALE_W-1:0] count_now = count_reg[count_index];
  wire [PRESCALE_W:0] count_plus = {1'b0, count_now} + 1'b1;
  wire prescale_on = prescale != {PRESCALE_W{1'b0}};
  wire prescale_hit = prescale_on && (count_now == {PRESCALE_W{1'b0}});
  wire [PRESCALE_W-1:0] count_next = (count_plus >= {1'b0, prescale}) ? {PRESCALE_W{1'b0}} :
      count_plus[PRESCALE_W-1:0];

  // A trigger time behind the last one gives no credit and leaves the last
  // time alone, because events may reach the sampler slightly out of order.
  wire [`BRN_TICK_W-1:0] elapsed = trigger_tick - last_reg;
  wire behind = !fresh_reg && elapsed[`BRN_TICK_W-1];

  integer count;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (count = 0; count < NUM_COUNTS; count = count + 1) count_reg[count] <= {PRESCALE_W{1'b0}};
    end else if (step_reg == STEP_PRESCALE && table_rsp_valid && prescale_on) begin
      count_reg[count_index] <= count_next;
    end
  end

  always @(posedge clk) begin
    if (step_reg == STEP_PRESCALE) begin
      selected_reg  <= table_rsp_valid && prescale_hit;
      elapsed_reg   <= (fresh_reg || behind) ? 31'd0 : elapsed[30:0];
      move_last_reg <= !behind;
    end
  end

  // ---- Token bucket ------------------------------------------------------------------

  wire [LEVEL_W-1:0] cap_now = raw_burst * TOKEN;

  always @(posedge clk) begin
    if (step_reg == STEP_CREDIT) begin
      credit_reg <= elapsed_reg * rate_reg;
      cap_reg    <= burst_reg * TOKEN;
    end
  end

  wire [CREDIT_W:0] sum_wide = {1'b0, credit_reg} + {{(CREDIT_W - LEVEL_W + 1) {1'b0}}, level_reg};
  wire              sum_over = sum_wide > {{(CREDIT_W - LEVEL_W + 1) {1'b0}}, cap_reg};

  always @(posedge clk) begin
    if (step_reg == STEP_LEVEL) sum_reg <= sum_over ? cap_reg : sum_wide[LEVEL_W-1:0];
  end

  wire deciding = step_reg == STEP_DECIDE;
  wire has_token = sum_reg >= TOKEN;
  wire send = deciding && selected_reg && has_token && room;

  // While sampling is off the bucket is kept full and forgets the last time.
  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= {LEVEL_W{1'b0}};
      last_reg  <= {`BRN_TICK_W{1'b0}};
      fresh_reg <= 1'b0;
    end else if (deciding && selected_reg) begin
      level_reg <= send ? sum_reg - TOKEN : sum_reg;
      if (move_last_reg) last_reg <= trigger_tick;
      fresh_reg <= 1'b0;
    end else if (step_reg == STEP_IDLE && !raw_en) begin
      level_reg <= cap_now;
      fresh_reg <= 1'b1;
    end
  end

  // ---- Step sequence -------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= STEP_IDLE;
    end else begin
      case (step_reg)
        STEP_IDLE:     step_reg <= (take && raw_en) ? STEP_READ : STEP_IDLE;
        STEP_READ:     step_reg <= STEP_WAIT;
        STEP_WAIT:     step_reg <= STEP_PRESCALE;
        STEP_PRESCALE: step_reg <= STEP_CREDIT;
        STEP_CREDIT:   step_reg <= STEP_LEVEL;
        STEP_LEVEL:    step_reg <= STEP_DECIDE;
        default:       step_reg <= STEP_IDLE;
      endcase
    end
  end

  assign raw_cnt_valid  = deciding && selected_reg;
  assign raw_cnt_parity = parity;
  assign raw_cnt_sent   = send;

  wire holding = step_reg != STEP_IDLE;

  assign raw_holds_parity = {holding && parity, holding && !parity};

  // ---- Raw buffer ----------------------------------------------------------------------

  wire [`BRN_RAW_DEPTH_W-1:0] buffer_count;

  brn_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (`BRN_RAW_BUFFER_DEPTH),
      .COUNT_W(`BRN_RAW_DEPTH_W)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(send),
      .s_ready(room),
      .s_data({
        raw,
        record_reg[RUN_LSB+:SCORE_W],
        record_reg[WIN_LSB+:SCORE_W],
        class_index,
        ambiguous,
        bank,
        parity,
        image_reg,
        trigger_time_reg
      }),
      .m_valid(entry_valid),
      .m_ready(entry_pop),
      .m_data(entry_data),
      .count(buffer_count)
  );

  wire unused_count = ^buffer_count;

  assign busy = holding || entry_valid || (!raw_en && !fresh_reg);

endmodule
