// ============================================================================
// brn_cfg_checker.sv : handshake, SPI and sequence assertions for brn_cfg
// ============================================================================

`include "brn_defs.vh"

module brn_cfg_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        busy,
    input logic [ 3:0] state,
    input logic        cfg_wr_valid,
    input logic        cfg_wr_ready,
    input logic        cfg_wr_bank,
    input logic [ 3:0] cfg_wr_table,
    input logic [12:0] cfg_wr_addr,
    input logic [31:0] cfg_wr_data,
    input logic        m_log_valid,
    input logic        m_log_ready,
    input logic [31:0] m_log_data,
    input logic        activate_valid,
    input logic        activate_ready,
    input logic        activate_bank,
    input logic        activate_safe,
    input logic        swap_set_valid,
    input logic        swap_clear_valid,
    input logic        reload_pending,
    input logic        reload_done_valid,
    input logic        boot_done,
    input logic        spi_sclk,
    input logic        spi_cs_n,
    input logic        spi_mosi,
    input logic [ 1:0] seq_fifo_count,
    input logic [ 1:0] seq_pending,
    input logic        seq_fifo_push,
    input logic        seq_fifo_room,
    input logic        parse_byte_valid,
    input logic        parse_byte_ready,
    input logic [ 7:0] parse_byte,
    input logic        cfg_busy,
    input logic        upl_cmd_accept,
    input logic        upload_busy,
    input logic        upload_done_pulse,
    input logic [ 2:0] upload_command,
    input logic        upload_running,
    input logic        pb_req_valid,
    input logic        pb_req_we
);

  localparam logic [3:0] ST_RESTART = 4'd14;
  localparam logic [7:0] SLOT_B_HIGH = 8'h01;

  // A $past value is taken only when no reset edge lies between its tick and this one
  logic past_valid;

  always_ff @(posedge clk) past_valid <= rst_n;

  // ---- Handshakes ------------------------------------------------------------

  write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_valid && !cfg_wr_ready |=> cfg_wr_valid && $stable(
      cfg_wr_bank
  ) && $stable(
      cfg_wr_table
  ) && $stable(
      cfg_wr_addr
  ) && $stable(
      cfg_wr_data
  ))
  else $error("brn_cfg: configuration write changed or dropped before it was taken");

  write_table_known :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_wr_valid |-> cfg_wr_table <= `BRN_TABLE_ANOMALY)
  else $error("brn_cfg: write to a table without an owner");

  network_write_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_valid && cfg_wr_table == `BRN_TABLE_NETWORK |->
      cfg_wr_addr[4:0] <= 5'd17 && cfg_wr_addr[12:5] < `BRN_NET_ROWS)
  else $error("brn_cfg: network write outside rows 0 to 135 or words 0 to 17");

  anomaly_write_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_wr_valid && cfg_wr_table == `BRN_TABLE_ANOMALY |->
      cfg_wr_addr[4:0] <= 5'd5 && cfg_wr_addr[12:5] < `BRN_ANOM_ROWS)
  else $error("brn_cfg: anomaly write outside rows 0 to 63 or words 0 to 5");

  log_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_log_valid && !m_log_ready |=> m_log_valid && $stable(
      m_log_data
  ))
  else $error("brn_cfg: log entry changed or dropped before it was taken");

  // Recovery from an illegal state withdraws an activation on purpose.
  activate_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      activate_valid && !activate_ready |=>
      (activate_valid && $stable(
      activate_bank
  ) && $stable(
      activate_safe
  )) || state == ST_RESTART)
  else $error("brn_cfg: activation changed or dropped before it was acknowledged");

  swap_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(swap_set_valid && swap_clear_valid))
  else $error("brn_cfg: swap set and clear in one tick");

  reload_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && reload_done_valid |-> $past(
      reload_pending
  ))
  else $error("brn_cfg: reload done without a reload request");

  boot_done_kept :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(boot_done) |-> boot_done)
  else $error("brn_cfg: boot done fell");

  work_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_wr_valid || m_log_valid || activate_valid || !spi_cs_n) |-> busy)
  else $error("brn_cfg: work in progress with busy low");

  // ---- SPI pins --------------------------------------------------------------

  sclk_low_deselected :
  assert property (@(posedge clk) disable iff (!rst_n) spi_cs_n |-> !spi_sclk && !spi_mosi)
  else $error("brn_cfg: SCLK or MOSI active with chip select high");

  select_with_sclk_low :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && spi_cs_n != $past(
      spi_cs_n
  ) |-> !spi_sclk && !$past(
      spi_sclk
  ))
  else $error("brn_cfg: chip select changed with SCLK high");

  // ---- Read data flow ------------------------------------------------------------

  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fifo_count + seq_pending <= 3'd2)
  else $error("brn_cfg: more read bytes in flight than FIFO words");

  byte_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fifo_push |-> seq_fifo_room)
  else $error("brn_cfg: a read byte arrived at a full FIFO");

  byte_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      parse_byte_valid && !parse_byte_ready |=> parse_byte_valid && $stable(
      parse_byte
  ))
  else $error("brn_cfg: read byte changed or dropped before the parser took it");

  // ---- Slot B protection ------------------------------------------------------

  // Bytes as the part sees them: MOSI taken at each rising SCLK edge while selected
  logic [2:0] pin_bit_count;
  logic [1:0] pin_byte_count;
  logic [6:0] pin_shift;
  logic [7:0] pin_opcode;
  logic       pin_high_done;
  logic [7:0] pin_high;
  logic       sclk_prev;

  wire        sclk_rise = past_valid && spi_sclk && !sclk_prev;
  wire  [7:0] pin_byte = {pin_shift[6:0], spi_mosi};
  wire        pin_write = (pin_opcode == 8'h02) || (pin_opcode == 8'h20) || (pin_opcode == 8'hD8);

  always_ff @(posedge clk) begin
    sclk_prev     <= spi_sclk;
    pin_high_done <= 1'b0;
    if (!rst_n || spi_cs_n) begin
      pin_shift      <= 7'h00;
      pin_bit_count  <= 3'd0;
      pin_byte_count <= 2'd0;
      pin_opcode     <= 8'h00;
      pin_high       <= 8'h00;
    end else if (sclk_rise) begin
      pin_shift     <= pin_byte[6:0];
      pin_bit_count <= pin_bit_count + 3'd1;
      if (pin_bit_count == 3'd7) begin
        if (pin_byte_count == 2'd0) pin_opcode <= pin_byte;
        if (pin_byte_count == 2'd1) begin
          pin_high      <= pin_byte;
          pin_high_done <= 1'b1;
        end
        if (pin_byte_count != 2'd3) pin_byte_count <= pin_byte_count + 2'd1;
      end
    end
  end

  slot_b_never_written :
  assert property (@(posedge clk) disable iff (!rst_n) pin_high_done && pin_write |->
      pin_high != SLOT_B_HIGH)
  else $error("brn_cfg: erase or program addressed to image B's slot");

  // ---- Uploads ---------------------------------------------------------------

  upload_refused_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) upl_cmd_accept |-> !cfg_busy)
  else $error("brn_cfg: upload command accepted while the engine is busy");

  upload_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) upload_done_pulse |-> !upload_busy)
  else $error("brn_cfg: upload done with the command still busy");

  // The system unit refuses these writes, so none may reach the engine
  page_write_kept_from_program :
  assert property (@(posedge clk) disable iff (!rst_n) pb_req_valid && pb_req_we |-> !(
      upload_running && upload_command == `BRN_UPL_CMD_PROGRAM))
  else $error("brn_cfg: page buffer write offered while a program runs");

endmodule
