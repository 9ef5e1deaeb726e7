// ============================================================================
// brn_table_2bank.v : two-bank parameter table with scrub client
// ============================================================================

module brn_table_2bank #(
    parameter MEMS         = 1,
    parameter MEM_W        = 1,
    parameter DEPTH        = 2,
    parameter ADDR_W       = 1,
    parameter DATA_W       = 16,
    parameter SCRUB_BASE   = 0,
    parameter SCRUB_SPAN   = MEMS << ADDR_W,
    parameter HOLE_OWNER   = 1,
    parameter SCRUB_WORDS  = 2,
    parameter SCRUB_ADDR_W = 12,
    parameter COUNT_W      = 3,
    parameter MAX_WAIT     = 16
) (
    input  wire                    clk,
    input  wire                    rst_n,
    output wire                    init_done,
    // Read of one word of every memory, answered two ticks later
    input  wire                    rd_en,
    input  wire [      ADDR_W-1:0] rd_addr,
    output wire                    rsp_valid,
    output wire [ MEMS*DATA_W-1:0] rsp_data,
    output wire [        MEMS-1:0] rsp_ue,
    // Write of one word of one memory
    input  wire                    wr_valid,
    output wire                    wr_ready,
    input  wire [       MEM_W-1:0] wr_mem,
    input  wire [      ADDR_W-1:0] wr_addr,
    input  wire [      DATA_W-1:0] wr_data,
    // Scrub client
    input  wire                    s_scrub_valid,
    output wire                    s_scrub_ready,
    input  wire [SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                    scrub_rsp_valid,
    output wire                    scrub_rsp_corrected,
    output wire                    scrub_rsp_uncorrectable,
    // Error counts and reports
    output wire [     COUNT_W-1:0] fn_corrected,
    output wire [     COUNT_W-1:0] fn_uncorrectable,
    output wire                    ue_report,
    output wire [             1:0] param_ue
);

  localparam SPAN_W = MEM_W + ADDR_W;
  localparam [31:0] BASE_VALUE = SCRUB_BASE;
  localparam [31:0] SPAN_VALUE = SCRUB_SPAN;
  localparam [31:0] END_VALUE = SCRUB_WORDS;
  localparam [31:0] MEMS_VALUE = MEMS;
  localparam [31:0] DEPTH_VALUE = DEPTH;
  localparam [SCRUB_ADDR_W-1:0] BASE_ADDR = BASE_VALUE[SCRUB_ADDR_W-1:0];
  localparam [SCRUB_ADDR_W-1:0] SPAN_ADDR = SPAN_VALUE[SCRUB_ADDR_W-1:0];
  localparam [SCRUB_ADDR_W-1:0] END_ADDR = END_VALUE[SCRUB_ADDR_W-1:0];
  localparam [MEM_W:0] MEM_COUNT = MEMS_VALUE[MEM_W:0];
  localparam [ADDR_W:0] WORD_COUNT = DEPTH_VALUE[ADDR_W:0];
  localparam integer WAIT_LAST = MAX_WAIT - 1;
  localparam [4:0] WAIT_LIMIT = WAIT_LAST[4:0];

  // ---- Scrub address decode ----------------------------------------------------

  // An address below the base wraps to an offset past the span
  wire [SCRUB_ADDR_W-1:0] scrub_offset = s_scrub_addr - BASE_ADDR;
  wire [MEM_W-1:0] scrub_mem = scrub_offset[SPAN_W-1:ADDR_W];
  wire [ADDR_W-1:0] scrub_word = scrub_offset[ADDR_W-1:0];
  wire scrub_in_span = (scrub_offset < SPAN_ADDR);
  wire scrub_past_end = (HOLE_OWNER != 0) && (s_scrub_addr >= END_ADDR);
  wire scrub_word_real = ({1'b0, scrub_mem} < MEM_COUNT) && ({1'b0, scrub_word} < WORD_COUNT);
  wire scrub_hole = s_scrub_valid && (scrub_past_end || (scrub_in_span && !scrub_word_real));
  wire scrub_claim = s_scrub_valid && scrub_in_span && scrub_word_real;

  // ---- Write hold for a waiting scrub ---------------------------------------------

  // A scrub access that waited MAX_WAIT ticks behind writes gets the next
  // tick: writes are held for that tick.
  wire [MEMS-1:0] scrub_waiting;
  reg [4:0] wait_count_reg;
  reg write_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_count_reg <= 5'd0;
      write_hold_reg <= 1'b0;
    end else begin
      if (|scrub_waiting) wait_count_reg <= wait_count_reg + 5'd1;
      else wait_count_reg <= 5'd0;
      write_hold_reg <= (|scrub_waiting) && (wait_count_reg == WAIT_LIMIT);
    end
  end

  assign wr_ready = init_done && !write_hold_reg;

  // ---- Memories ------------------------------------------------------------------

  wire [MEMS-1:0] mem_init;
  wire [MEMS-1:0] mem_rsp_valid;
  wire [MEMS-1:0] mem_rsp_corrected;
  wire [MEMS-1:0] mem_rsp_ue;
  wire [MEMS-1:0] mem_wr_valid;
  wire [MEMS-1:0] mem_scrub_valid;
  wire [MEMS-1:0] mem_scrub_ready;
  wire [MEMS-1:0] mem_scrub_rsp_valid;
  wire [MEMS-1:0] mem_scrub_rsp_corrected;
  wire [MEMS-1:0] mem_scrub_rsp_ue;

  genvar mem;
  generate
    for (mem = 0; mem < MEMS; mem = mem + 1) begin : g_mem
      localparam [MEM_W-1:0] MEM_ID = mem;

      /* verilator lint_off UNUSEDSIGNAL */
      // The response word, port activity and write ready are known here without them
      wire [ADDR_W-1:0] scrub_rsp_addr;
      wire a_cs_active;
      wire b_cs_active;
      wire mem_wr_ready;
      // Port B carries only writes and the scrub, so the scrub never waits long
      wire scrub_urgent;
      /* verilator lint_on UNUSEDSIGNAL */

      assign mem_wr_valid[mem] = wr_valid && !write_hold_reg && (wr_mem == MEM_ID);
      assign mem_scrub_valid[mem] = scrub_claim && (scrub_mem == MEM_ID);

      brn_ecc_ram_2p #(
          .DATA_W  (DATA_W),
          .DEPTH   (DEPTH),
          .ADDR_W  (ADDR_W),
          .SCRUB_EN(1)
      ) u_ram (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .init_done              (mem_init[mem]),
          .a_rd_en                (rd_en),
          .a_rd_addr              (rd_addr),
          .a_rsp_valid            (mem_rsp_valid[mem]),
          .a_rsp_data             (rsp_data[mem*DATA_W+:DATA_W]),
          .a_rsp_corrected        (mem_rsp_corrected[mem]),
          .a_rsp_uncorrectable    (mem_rsp_ue[mem]),
          .s_wr_valid             (mem_wr_valid[mem]),
          .s_wr_ready             (mem_wr_ready),
          .s_wr_addr              (wr_addr),
          .s_wr_data              (wr_data),
          .s_scrub_valid          (mem_scrub_valid[mem]),
          .s_scrub_ready          (mem_scrub_ready[mem]),
          .s_scrub_addr           (scrub_word),
          .scrub_rsp_valid        (mem_scrub_rsp_valid[mem]),
          .scrub_rsp_addr         (scrub_rsp_addr),
          .scrub_rsp_corrected    (mem_scrub_rsp_corrected[mem]),
          .scrub_rsp_uncorrectable(mem_scrub_rsp_ue[mem]),
          .scrub_waiting          (scrub_waiting[mem]),
          .scrub_urgent           (scrub_urgent),
          .a_cs_active            (a_cs_active),
          .b_cs_active            (b_cs_active)
      );
    end
  endgenerate

  assign init_done = &mem_init;
  assign rsp_valid = &mem_rsp_valid;
  assign rsp_ue    = mem_rsp_ue;

  // ---- Scrub answers -----------------------------------------------------------------

  reg hole_s1_reg;
  reg hole_s2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hole_s1_reg <= 1'b0;
      hole_s2_reg <= 1'b0;
    end else begin
      hole_s1_reg <= scrub_hole && init_done;
      hole_s2_reg <= hole_s1_reg;
    end
  end

  assign s_scrub_ready = (|(mem_scrub_valid & mem_scrub_ready)) || (scrub_hole && init_done);
  assign scrub_rsp_valid = (|mem_scrub_rsp_valid) || hole_s2_reg;
  assign scrub_rsp_corrected = |mem_scrub_rsp_corrected;
  assign scrub_rsp_uncorrectable = |mem_scrub_rsp_ue;

  // The word of a scrub response, for its bank and the count flags
  reg [ADDR_W-1:0] scrub_word_s1_reg;
  reg [ADDR_W-1:0] scrub_word_s2_reg;

  always @(posedge clk) begin
    scrub_word_s1_reg <= scrub_word;
    scrub_word_s2_reg <= scrub_word_s1_reg;
  end

  // ---- Functional error flags --------------------------------------------------------

  // Each memory flags a corrected word once per upset and writes it back itself. An
  // uncorrectable word counts once until it is rewritten. The clear waits two ticks
  // after the write, so a read issued beside the write, which returns the old word, is
  // not counted again.
  reg  [    ADDR_W-1:0] rd_addr_s1_reg;
  reg  [    ADDR_W-1:0] rd_addr_s2_reg;
  reg  [      MEMS-1:0] wr_fire_s1_reg;
  reg  [      MEMS-1:0] wr_fire_s2_reg;
  reg  [    ADDR_W-1:0] wr_addr_s1_reg;
  reg  [    ADDR_W-1:0] wr_addr_s2_reg;
  wire [MEMS*DEPTH-1:0] counted_ue;
  reg  [MEMS*DEPTH-1:0] counted_ue_next;
  reg  [     DEPTH-1:0] counted_word;
  reg  [     COUNT_W:0] ce_sum;
  reg  [     COUNT_W:0] ue_sum;
  reg                   new_ue;
  reg                   ue_report_reg;
  reg  [           1:0] param_ue_reg;
  reg  [           1:0] param_ue_next;
  wire [      MEMS-1:0] wr_fire = mem_wr_valid & {MEMS{init_done}};
  wire                  rd_bank = rd_addr_s2_reg[ADDR_W-1];
  wire                  scrub_bank = scrub_word_s2_reg[ADDR_W-1];

  always @(posedge clk) begin
    rd_addr_s1_reg <= rd_addr;
    rd_addr_s2_reg <= rd_addr_s1_reg;
    wr_addr_s1_reg <= wr_addr;
    wr_addr_s2_reg <= wr_addr_s1_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_fire_s1_reg <= {MEMS{1'b0}};
      wr_fire_s2_reg <= {MEMS{1'b0}};
    end else begin
      wr_fire_s1_reg <= wr_fire;
      wr_fire_s2_reg <= wr_fire_s1_reg;
    end
  end

  integer index;
  always @* begin
    ce_sum          = {(COUNT_W + 1) {1'b0}};
    ue_sum          = {(COUNT_W + 1) {1'b0}};
    new_ue          = 1'b0;
    param_ue_next   = 2'b00;
    counted_ue_next = counted_ue;
    for (index = 0; index < MEMS; index = index + 1) begin
      if (mem_rsp_corrected[index]) ce_sum = ce_sum + 1'b1;
      counted_word = counted_ue[index*DEPTH+:DEPTH];
      if (mem_rsp_ue[index] && !counted_word[rd_addr_s2_reg]) begin
        ue_sum = ue_sum + 1'b1;
        new_ue = 1'b1;
        param_ue_next[rd_bank] = 1'b1;
        counted_word[rd_addr_s2_reg] = 1'b1;
      end
      if (wr_fire_s2_reg[index]) counted_word[wr_addr_s2_reg] = 1'b0;
      counted_ue_next[index*DEPTH+:DEPTH] = counted_word;
    end
    if (|mem_scrub_rsp_ue) param_ue_next[scrub_bank] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ue_report_reg <= 1'b0;
      param_ue_reg  <= 2'b00;
    end else begin
      ue_report_reg <= new_ue;
      param_ue_reg  <= param_ue_next;
    end
  end

  // The map decides which uncorrectable reads are counted, so it is voted like the counts
  /* verilator lint_off PINCONNECTEMPTY */
  brn_tmr_reg #(
      .WIDTH(MEMS * DEPTH)
  ) u_counted_ue (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (counted_ue_next),
      .q       (counted_ue),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [COUNT_W-1:0] fn_corrected_next = ce_sum[COUNT_W] ? {COUNT_W{1'b1}} : ce_sum[COUNT_W-1:0];
  wire [COUNT_W-1:0] fn_uncorrectable_next = ue_sum[COUNT_W] ? {COUNT_W{1'b1}} : ue_sum[COUNT_W-1:0];

  brn_err_report #(
      .WIDTH(COUNT_W)
  ) u_err_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .we                (1'b1),
      .corrected_next    (fn_corrected_next),
      .uncorrectable_next(fn_uncorrectable_next),
      .corrected         (fn_corrected),
      .uncorrectable     (fn_uncorrectable)
  );

  assign ue_report = ue_report_reg;
  assign param_ue  = param_ue_reg;

endmodule
