// ============================================================================
// brn_cfg_checker.sv : handshake, SPI and sequence assertions for brn_cfg
// ============================================================================

module brn_cfg_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        busy,
    input logic [ 4:0] state,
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
    input logic [ 7:0] parse_byte
);

  localparam logic [4:0] ST_RESTART = 5'd21;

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
  assert property (@(posedge clk) disable iff (!rst_n) cfg_wr_valid |-> cfg_wr_table <= 4'd8)
  else $error("brn_cfg: write to a table without an owner");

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
  assert property (@(posedge clk) disable iff (!rst_n) reload_done_valid |-> $past(reload_pending))
  else $error("brn_cfg: reload done without a reload request");

  boot_done_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(boot_done) |-> boot_done)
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
  assert property (@(posedge clk) disable iff (!rst_n) spi_cs_n != $past(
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

endmodule
