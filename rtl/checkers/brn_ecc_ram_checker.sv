// ============================================================================
// brn_ecc_ram_checker.sv : init, latency and scrub assertions for ECC RAMs
// ============================================================================

`include "brn_defs.vh"

module brn_ecc_ram_checker #(
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_done,
    input logic              req_valid,
    input logic              req_ready,
    input logic              read_fire,
    input logic              write_fire,
    input logic [ADDR_W-1:0] write_addr,
    input logic              rsp_valid,
    input logic              rsp_corrected,
    input logic              rsp_uncorrectable,
    input logic              scrub_valid,
    input logic              scrub_ready,
    input logic [ADDR_W-1:0] scrub_addr,
    input logic              scrub_rsp_valid,
    input logic [ADDR_W-1:0] scrub_rsp_addr,
    input logic              scrub_rsp_corrected,
    input logic              scrub_rsp_uncorrectable,
    input logic              scrub_waiting,
    input logic              scrub_urgent,
    input logic              ram_write,
    input logic [ADDR_W-1:0] ram_addr
);

  logic scrub_fire;
  logic writeback;

  assign scrub_fire = scrub_valid && scrub_ready;
  // Any write after init that is not a functional write is a scrub write-back
  assign writeback  = ram_write && init_done && !write_fire;

  // ---- Initialization ------------------------------------------------------

  no_accept_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !req_ready && !scrub_ready && !read_fire && !write_fire)
  else $error("ecc ram: request accepted before init_done");

  init_done_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("ecc ram: init_done fell without reset");

  // ---- Read latency --------------------------------------------------------

  response_two_cycles_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> ##2 rsp_valid)
  else $error("ecc ram: no response two cycles after an accepted read");

  no_response_without_read :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(read_fire, 2))
  else $error("ecc ram: response without a read two cycles before");

  response_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rsp_corrected && rsp_uncorrectable) && ((rsp_corrected || rsp_uncorrectable) -> rsp_valid))
  else $error("ecc ram: inconsistent response flags");

  // ---- Scrub reads ---------------------------------------------------------

  scrub_only_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_ready |-> !req_valid)
  else $error("ecc ram: scrub granted beside a functional request");

  scrub_response_two_cycles_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_fire |-> ##2 scrub_rsp_valid && scrub_rsp_addr == $past(
      scrub_addr, 2
  ))
  else $error("ecc ram: scrub response missing or with the wrong address");

  no_scrub_response_without_read :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_rsp_valid |-> $past(scrub_fire, 2))
  else $error("ecc ram: scrub response without a scrub read");

  scrub_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(scrub_rsp_corrected && scrub_rsp_uncorrectable) &&
      ((scrub_rsp_corrected || scrub_rsp_uncorrectable) -> scrub_rsp_valid))
  else $error("ecc ram: inconsistent scrub response flags");

  waiting_only_when_port_taken :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_waiting |-> req_valid && init_done)
  else $error("ecc ram: scrub_waiting without a functional request");

  // ---- Waiting bound -------------------------------------------------------

  int unsigned waited;

  always_ff @(posedge clk) begin
    if (!rst_n) waited <= 0;
    else if (!scrub_waiting) waited <= 0;
    else if (waited < `BRN_SCRUB_MAX_WAIT) waited <= waited + 1;
  end

  urgent_after_max_wait :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_urgent == (waited >= `BRN_SCRUB_MAX_WAIT))
  else $error("ecc ram: scrub_urgent does not follow %0d waiting cycles", `BRN_SCRUB_MAX_WAIT);

  no_request_while_urgent :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_urgent |-> !req_valid)
  else $error("ecc ram: functional request while scrub_urgent is high");

  // ---- Write-back tracking -------------------------------------------------

  logic [ADDR_W-1:0] tracked_addr;
  logic              tracked_dirty;
  logic              tracked_eligible;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_addr     <= '0;
      tracked_dirty    <= 1'b0;
      tracked_eligible <= 1'b0;
    end else begin
      if (scrub_fire) begin
        tracked_addr     <= scrub_addr;
        tracked_dirty    <= 1'b0;
        tracked_eligible <= 1'b0;
      end else begin
        if (write_fire && write_addr == tracked_addr) tracked_dirty <= 1'b1;
        if (scrub_rsp_valid && scrub_rsp_corrected) tracked_eligible <= 1'b1;
        else if (writeback) tracked_eligible <= 1'b0;
      end
    end
  end

  // ---- Write-back rules ----------------------------------------------------

  writeback_only_after_corrected_scrub :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback |-> tracked_eligible && ram_addr == tracked_addr)
  else $error("ecc ram: write-back without a corrected scrub read of that word");

  writeback_never_after_functional_write :
  assert property (@(posedge clk) disable iff (!rst_n) writeback |-> !tracked_dirty)
  else $error("ecc ram: write-back after a functional write to the same word");

  writeback_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) writeback |-> !req_valid)
  else $error("ecc ram: write-back beside a functional request");

  writeback_when_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_eligible && !tracked_dirty && !req_valid |-> writeback)
  else $error("ecc ram: pending write-back not made in a free cycle");

endmodule
