// ============================================================================
// brn_netmem_checker.sv : write-back assertions of the network memory
// ============================================================================

`include "brn_defs.vh"

module brn_netmem_checker #(
    parameter int ADDR_W = 9
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_done,
    input logic [ADDR_W-1:0] read_addr,
    input logic              rsp_corrected,
    input logic              write_fire,
    input logic [ADDR_W-1:0] write_addr,
    input logic              scrub_fire,
    input logic [ADDR_W-1:0] scrub_addr,
    input logic              scrub_rsp_valid,
    input logic              scrub_rsp_corrected,
    input logic              scrub_rsp_uncorrectable,
    input logic [ADDR_W-1:0] scrub_rsp_addr,
    input logic              side_slot,
    input logic              ram_write,
    input logic [ADDR_W-1:0] ram_addr
);

  logic writeback;

  // Any write after init that is not a row write is a write-back
  assign writeback = ram_write && init_done && !write_fire;

  // ---- Reference of the write-back slot ------------------------------------

  logic              scrub_dirty;
  logic              scrub_in_flight;
  logic [ADDR_W-1:0] scrub_row;
  logic [ADDR_W-1:0] slot_addr;
  logic              slot_pending;
  logic [ADDR_W-1:0] read_addr_s1;
  logic [ADDR_W-1:0] read_addr_s2;
  logic              read_stale_s2;
  logic              scrub_loads;

  assign scrub_loads = scrub_rsp_valid && scrub_rsp_corrected && !scrub_rsp_uncorrectable &&
      !scrub_dirty && !(write_fire && write_addr == scrub_rsp_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_dirty     <= 1'b0;
      scrub_in_flight <= 1'b0;
      scrub_row       <= '0;
      slot_addr       <= '0;
      slot_pending    <= 1'b0;
    end else begin
      if (scrub_fire) begin
        scrub_dirty     <= 1'b0;
        scrub_in_flight <= 1'b1;
        scrub_row       <= scrub_addr;
      end else begin
        if (write_fire && write_addr == scrub_row) scrub_dirty <= 1'b1;
        if (scrub_rsp_valid) scrub_in_flight <= 1'b0;
      end
      if (scrub_loads) begin
        slot_pending <= 1'b1;
        slot_addr    <= scrub_rsp_addr;
      end else if (rsp_corrected) begin
        slot_pending <= 1'b1;
        slot_addr    <= read_addr_s2;
      end else if (writeback || (write_fire && write_addr == slot_addr)) begin
        slot_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    read_addr_s1  <= read_addr;
    read_addr_s2  <= read_addr_s1;
    read_stale_s2 <= ram_write && ram_addr == read_addr_s1;
  end

  // ---- Rules ---------------------------------------------------------------

  writeback_only_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback |-> slot_pending && ram_addr == slot_addr)
  else $error("netmem: write-back without a pending corrected read of that row");

  writeback_only_in_side_slot :
  assert property (@(posedge clk) disable iff (!rst_n) writeback |-> side_slot && !write_fire)
  else $error("netmem: write-back outside a free side slot");

  writeback_when_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_pending && side_slot && !write_fire |-> writeback)
  else $error("netmem: pending write-back not made in a free side slot");

  flagged_read_takes_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_corrected |-> !slot_pending && !scrub_in_flight && !scrub_fire)
  else $error("netmem: corrected read flagged while the write-back slot is taken");

  flagged_read_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_corrected |-> !read_stale_s2 && !(ram_write && ram_addr == read_addr_s2))
  else $error("netmem: corrected read flagged for a row written since the read");

  no_scrub_while_slot_taken :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_fire |-> !slot_pending)
  else $error("netmem: scrub read granted while a write-back is pending");

endmodule
