// ============================================================================
// brn_ecc_ram_checker.sv : port and write-back assertions for ECC memories
// ============================================================================

`include "brn_defs.vh"

module brn_ecc_ram_checker #(
    parameter int    ADDR_W     = 8,
    parameter int    SCRUB_EN   = 1,
    parameter int    PORT_RULES = 1,
    parameter string NAME       = "ecc ram"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_done,
    input logic [ADDR_W-1:0] read_addr,
    input logic              write_fire,
    input logic [ADDR_W-1:0] write_addr,
    input logic              rsp_corrected,
    input logic              scrub_valid,
    input logic              scrub_ready,
    input logic [ADDR_W-1:0] scrub_addr,
    input logic              scrub_rsp_valid,
    input logic [ADDR_W-1:0] scrub_rsp_addr,
    input logic              scrub_rsp_corrected,
    input logic              scrub_rsp_uncorrectable,
    input logic              writeback_slot,
    input logic              ram_write,
    input logic [ADDR_W-1:0] ram_addr,
    // Read only by the port rules
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              req_valid,
    input logic              req_ready,
    input logic              read_fire,
    input logic              rsp_valid,
    input logic              rsp_uncorrectable,
    input logic              scrub_waiting,
    input logic              scrub_urgent
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic scrub_fire;
  logic writeback;

  assign scrub_fire = scrub_valid && scrub_ready;
  // Any write after init that is not a functional write is a scrub write-back
  assign writeback  = ram_write && init_done && !write_fire;

  // rst_n of the two ticks before, newest in bit 0. A $past value is taken only when
  // no reset edge lies between its tick and this one.
  logic [1:0] past_valid;

  always_ff @(posedge clk) past_valid <= {past_valid[0], rst_n};

  // ---- Port rules ----------------------------------------------------------

  // A memory with its own port timing, such as the network row memory, sets
  // PORT_RULES to 0 and keeps the write-back rules only
  if (PORT_RULES != 0) begin : g_port
    no_accept_before_init :
    assert property (@(posedge clk) disable iff (!rst_n)
        !init_done |-> !req_ready && !scrub_ready && !read_fire && !write_fire)
    else $error("%s: request accepted before init_done", NAME);

    init_done_sticks :
    assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
    else $error("%s: init_done fell without reset", NAME);

    // ---- Read latency --------------------------------------------------------

    response_two_cycles_after_read :
    assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> ##2 rsp_valid)
    else $error("%s: no response two cycles after an accepted read", NAME);

    no_response_without_read :
    assert property (@(posedge clk) disable iff (!rst_n) &past_valid && rsp_valid |-> $past(
        read_fire, 2
    ))
    else $error("%s: response without a read two cycles before", NAME);

    response_flags_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rsp_corrected && rsp_uncorrectable) && ((rsp_corrected || rsp_uncorrectable) -> rsp_valid))
    else $error("%s: inconsistent response flags", NAME);

    // ---- Scrub reads ---------------------------------------------------------

    scrub_only_in_free_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) scrub_ready |-> !req_valid)
    else $error("%s: scrub granted beside a functional request", NAME);

    scrub_response_two_cycles_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        scrub_fire |-> ##2 scrub_rsp_valid && scrub_rsp_addr == $past(
        scrub_addr, 2
    ))
    else $error("%s: scrub response missing or with the wrong address", NAME);

    no_scrub_response_without_read :
    assert property (@(posedge clk) disable iff (!rst_n) &past_valid && scrub_rsp_valid |-> $past(
        scrub_fire, 2
    ))
    else $error("%s: scrub response without a scrub read", NAME);

    scrub_flags_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(scrub_rsp_corrected && scrub_rsp_uncorrectable) &&
        ((scrub_rsp_corrected || scrub_rsp_uncorrectable) -> scrub_rsp_valid))
    else $error("%s: inconsistent scrub response flags", NAME);

    waiting_only_when_port_taken :
    assert property (@(posedge clk) disable iff (!rst_n) scrub_waiting |-> req_valid && init_done)
    else $error("%s: scrub_waiting without a functional request", NAME);

    // ---- Waiting bound -------------------------------------------------------

    int unsigned waited;

    always_ff @(posedge clk) begin
      if (!rst_n) waited <= 0;
      else if (!scrub_waiting) waited <= 0;
      else if (waited < `BRN_SCRUB_MAX_WAIT) waited <= waited + 1;
    end

    urgent_after_max_wait :
    assert property (@(posedge clk) disable iff (!rst_n) scrub_urgent == (waited >= `BRN_SCRUB_MAX_WAIT))
    else $error("%s: scrub_urgent does not follow %0d waiting cycles", NAME, `BRN_SCRUB_MAX_WAIT);

    no_request_while_urgent :
    assert property (@(posedge clk) disable iff (!rst_n) scrub_urgent |-> !req_valid)
    else $error("%s: functional request while scrub_urgent is high", NAME);
  end

  // ---- Write-back tracking -------------------------------------------------

  // Reference of the one write-back slot: loaded by a corrected scrub read whose word
  // was not written since, or by a flagged functional read, and emptied by the
  // write-back or by a functional write to the word.
  logic              scrub_dirty;
  // Read only by the rules of a wrapper with its scrub port enabled
  /* verilator lint_off UNUSEDSIGNAL */
  logic              scrub_in_flight;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ADDR_W-1:0] scrub_word;
  logic [ADDR_W-1:0] slot_addr;
  logic              slot_pending;
  logic [ADDR_W-1:0] read_addr_s1;
  logic [ADDR_W-1:0] read_addr_s2;
  logic              read_stale_s1;
  logic              read_stale_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              read_stale;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              scrub_loads;
  logic              read_loads;

  assign read_stale = read_stale_s2 || (ram_write && ram_addr == read_addr_s2);
  assign scrub_loads = scrub_rsp_valid && scrub_rsp_corrected && !scrub_rsp_uncorrectable &&
      !scrub_dirty && !(write_fire && write_addr == scrub_rsp_addr);
  assign read_loads = (SCRUB_EN != 0) && rsp_corrected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_dirty     <= 1'b0;
      scrub_in_flight <= 1'b0;
      scrub_word      <= '0;
      slot_addr       <= '0;
      slot_pending    <= 1'b0;
    end else begin
      if (scrub_fire) begin
        scrub_dirty     <= 1'b0;
        scrub_in_flight <= 1'b1;
        scrub_word      <= scrub_addr;
      end else begin
        if (write_fire && write_addr == scrub_word) scrub_dirty <= 1'b1;
        if (scrub_rsp_valid) scrub_in_flight <= 1'b0;
      end
      if (scrub_loads) begin
        slot_pending <= 1'b1;
        slot_addr    <= scrub_rsp_addr;
      end else if (read_loads) begin
        slot_pending <= 1'b1;
        slot_addr    <= read_addr_s2;
      end else if (writeback || (write_fire && write_addr == slot_addr)) begin
        slot_pending <= 1'b0;
      end
    end
  end

  // Address of each read and whether its word was written while it was in flight
  always_ff @(posedge clk) begin
    read_addr_s1  <= read_addr;
    read_addr_s2  <= read_addr_s1;
    read_stale_s1 <= ram_write && ram_addr == read_addr;
    read_stale_s2 <= read_stale_s1 || (ram_write && ram_addr == read_addr_s1);
  end

  // ---- Write-back rules ----------------------------------------------------

  writeback_only_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback |-> slot_pending && ram_addr == slot_addr)
  else $error("%s: write-back without a pending corrected read of that word", NAME);

  // writeback_slot marks the cycles free for a write-back: no functional request for
  // the wrappers, a side slot without a row write for the network memory
  writeback_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) writeback |-> writeback_slot)
  else $error("%s: write-back outside a free cycle", NAME);

  writeback_when_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) slot_pending && writeback_slot |-> writeback)
  else $error("%s: pending write-back not made in a free cycle", NAME);

  // ---- Functional corrections ----------------------------------------------

  // A functional read flags a corrected word only when it takes the free slot, so one
  // upset is flagged once
  if (SCRUB_EN != 0) begin : g_flagged
    flagged_read_takes_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_corrected |-> !slot_pending && !scrub_in_flight && !scrub_fire)
    else $error("%s: corrected read flagged while the write-back slot is taken", NAME);

    flagged_read_not_stale :
    assert property (@(posedge clk) disable iff (!rst_n) &past_valid && rsp_corrected |-> !read_stale)
    else $error("%s: corrected read flagged for a word written since the read", NAME);
  end

  no_scrub_while_slot_taken :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_fire |-> !slot_pending)
  else $error("%s: scrub read granted while a write-back is pending", NAME);

endmodule
