// ============================================================================
// hist_counter_cut.sv : counter memory cut keeping one watched word
// ============================================================================

// Replaces brn_ecc_ram_1p in the histogram proof. It keeps the timing of the
// functional port (ready after the zero init, response two ticks after a read) but
// stores only the word at watch_addr, a constant chosen by the solver. Reads of
// any other word return free data, and no word is ever found corrupted.
module brn_ecc_ram_1p #(
    parameter DATA_W   = 64,
    parameter DEPTH    = 256,
    parameter ADDR_W   = 8,
    parameter SCRUB_EN = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              init_done,
    input  logic              s_req_valid,
    output logic              s_req_ready,
    input  logic              s_req_we,
    input  logic [ADDR_W-1:0] s_req_addr,
    input  logic [DATA_W-1:0] s_req_wdata,
    output logic              rsp_valid,
    output logic [DATA_W-1:0] rsp_data,
    output logic              rsp_corrected,
    output logic              rsp_uncorrectable,
    input  logic              s_scrub_valid,
    output logic              s_scrub_ready,
    input  logic [ADDR_W-1:0] s_scrub_addr,
    output logic              scrub_rsp_valid,
    output logic [ADDR_W-1:0] scrub_rsp_addr,
    output logic              scrub_rsp_corrected,
    output logic              scrub_rsp_uncorrectable,
    output logic              scrub_waiting,
    output logic              scrub_urgent,
    output logic              cs_active
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // ---- Watched word ----------------------------------------------------------

  logic [ADDR_W-1:0] watch_addr;
  logic [DATA_W-1:0] word_reg;

  always_ff @(posedge clk) watch_addr <= watch_addr;

  // ---- Zero init -------------------------------------------------------------

  logic [ADDR_W-1:0] init_addr_reg;
  logic              init_done_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_addr_reg <= '0;
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == LAST_ADDR) init_done_reg <= 1'b1;
    end
  end

  assign init_done   = init_done_reg;
  assign s_req_ready = init_done_reg;

  // ---- Port ------------------------------------------------------------------

  wire               request = s_req_valid && init_done_reg;
  logic              read_stage1_reg;
  logic              read_stage2_reg;
  logic [DATA_W-1:0] read_data_reg;
  logic [DATA_W-1:0] read_code_reg;
  logic [DATA_W-1:0] other_word;

  always_ff @(posedge clk) begin
    if (rst_n && !init_done_reg && init_addr_reg == watch_addr) word_reg <= '0;
    else if (request && s_req_we && s_req_addr == watch_addr) word_reg <= s_req_wdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage1_reg <= 1'b0;
      read_stage2_reg <= 1'b0;
    end else begin
      read_stage1_reg <= request && !s_req_we;
      read_stage2_reg <= read_stage1_reg;
    end
  end

  always_ff @(posedge clk) begin
    read_data_reg <= (s_req_addr == watch_addr) ? word_reg : other_word;
    if (read_stage1_reg) read_code_reg <= read_data_reg;
  end

  assign rsp_valid               = read_stage2_reg;
  assign rsp_data                = read_code_reg;
  assign rsp_corrected           = 1'b0;
  assign rsp_uncorrectable       = 1'b0;
  assign s_scrub_ready           = 1'b0;
  assign scrub_rsp_valid         = 1'b0;
  assign scrub_rsp_addr          = '0;
  assign scrub_rsp_corrected     = 1'b0;
  assign scrub_rsp_uncorrectable = 1'b0;
  assign scrub_waiting           = 1'b0;
  assign scrub_urgent            = 1'b0;
  assign cs_active               = request;

endmodule
