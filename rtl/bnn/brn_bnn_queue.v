// ============================================================================
// brn_bnn_queue.v : 16-event classifier input queue on ECC flops
// ============================================================================

`include "brn_defs.vh"

module brn_bnn_queue #(
    parameter FEATURE_W = 128,
    parameter META_W    = 144
) (
    input  wire                         clk,
    input  wire                         rst_n,
    output wire                         init_done,
    input  wire                         push,
    input  wire [        FEATURE_W-1:0] push_features,
    input  wire [           META_W-1:0] push_meta,
    input  wire [                2-1:0] push_bank_parity,
    input  wire                         pop,
    output wire [                5-1:0] count,
    output wire                         full,
    output wire                         empty,
    output wire                         rsp_valid,
    output wire [        FEATURE_W-1:0] rsp_features,
    output wire [           META_W-1:0] rsp_meta,
    output wire                         rsp_features_uncorrectable,
    output wire                         rsp_meta_uncorrectable,
    output wire [                4-1:0] rsp_entry,
    output wire [                2-1:0] rsp_bank_parity,
    output wire                         cs_active,
    // Scrub client and functional error counts
    input  wire                         s_scrub_valid,
    output wire                         s_scrub_ready,
    input  wire [`BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                         scrub_rsp_valid,
    output wire                         scrub_rsp_corrected,
    output wire                         scrub_rsp_uncorrectable,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [ `BRN_ERR_COUNT_W-1:0] fn_uncorrectable
);

  // ---- Geometry ------------------------------------------------------------

  localparam DEPTH = 16;
  localparam PTR_W = 4;
  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] FULL_COUNT = 5'd16;

  // ---- Pointers ------------------------------------------------------------

  // Pointers and count live as long as the queue holds entries, and one upset among
  // them would lose or repeat entries for good, so they are triplicated.
  wire [  PTR_W-1:0] write_ptr_reg;
  wire [  PTR_W-1:0] read_ptr_reg;
  wire [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               pointer_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // The caller pushes only below FULL_COUNT and pops only when not empty
  wire               do_push = push && (count_reg != FULL_COUNT);
  wire               do_pop = pop && (count_reg != {COUNT_W{1'b0}});

  always @* begin
    count_next = count_reg;
    if (do_push && !do_pop) count_next = count_reg + 1'b1;
    else if (do_pop && !do_push) count_next = count_reg - 1'b1;
  end

  wire [PTR_W-1:0] write_ptr_next = do_push ? write_ptr_reg + 1'b1 : write_ptr_reg;
  wire [PTR_W-1:0] read_ptr_next = do_pop ? read_ptr_reg + 1'b1 : read_ptr_reg;

  brn_tmr_reg #(
      .WIDTH(2 * PTR_W + COUNT_W)
  ) u_pointers (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({write_ptr_next, read_ptr_next, count_next}),
      .q       ({write_ptr_reg, read_ptr_reg, count_reg}),
      .mismatch(pointer_mismatch)
  );

  assign count = count_reg;
  assign full  = (count_reg == FULL_COUNT);
  assign empty = (count_reg == {COUNT_W{1'b0}});

  // ---- Storage ---------------------------------------------------------------

  // Three instances keep each array under 4,096 bits and each codeword within the
  // SECDED width, so all stay in flops. The record with its channel heights is split
  // in two halves.
  localparam META_LOW_W = META_W / 2;
  localparam META_HIGH_W = META_W - META_LOW_W;

  wire             features_init_done;
  wire             meta_low_init_done;
  wire             meta_high_init_done;
  wire             features_a_cs;
  wire             features_b_cs;
  wire             meta_low_a_cs;
  wire             meta_low_b_cs;
  wire             meta_high_a_cs;
  wire             meta_high_b_cs;
  wire             meta_low_uncorrectable;
  wire             meta_high_uncorrectable;

  // ---- Bank and parity of each entry --------------------------------------------

  // Kept beside the meta word, so an event whose meta word fails still ends in its own half
  reg  [      1:0] bank_parity_reg         [0:DEPTH-1];
  reg  [PTR_W-1:0] entry_s1_reg;
  reg  [PTR_W-1:0] entry_s2_reg;
  reg  [      1:0] bank_parity_s1_reg;
  reg  [      1:0] bank_parity_s2_reg;

  always @(posedge clk) begin
    if (do_push) bank_parity_reg[write_ptr_reg] <= push_bank_parity;
  end

  // Read in the pop tick with the data words, because an arrival in the next tick can
  // refill the popped entry before its response.
  always @(posedge clk) begin
    entry_s1_reg       <= read_ptr_reg;
    entry_s2_reg       <= entry_s1_reg;
    bank_parity_s1_reg <= bank_parity_reg[read_ptr_reg];
    bank_parity_s2_reg <= bank_parity_s1_reg;
  end

  assign rsp_entry = entry_s2_reg;
  assign rsp_bank_parity = bank_parity_s2_reg;

  // ---- Scrub client ------------------------------------------------------------------

  // Word a[3:0] of the feature array (a[5:4] = 0), the low meta half (1) or the high
  // meta half (2); 48 and up are holes
  localparam SCRUB_ADDR_W = `BRN_SCRUB_ADDR_W;

  wire [1:0] scrub_array = s_scrub_addr[5:4];
  wire scrub_hole = s_scrub_valid &&
      ((s_scrub_addr[SCRUB_ADDR_W-1:6] != 0) || (scrub_array == 2'd3));
  wire features_scrub_valid = s_scrub_valid && !scrub_hole && (scrub_array == 2'd0);
  wire meta_low_scrub_valid = s_scrub_valid && !scrub_hole && (scrub_array == 2'd1);
  wire meta_high_scrub_valid = s_scrub_valid && !scrub_hole && (scrub_array == 2'd2);
  wire features_scrub_ready;
  wire meta_low_scrub_ready;
  wire meta_high_scrub_ready;
  wire features_scrub_rsp_valid;
  wire meta_low_scrub_rsp_valid;
  wire meta_high_scrub_rsp_valid;
  wire features_scrub_corrected;
  wire meta_low_scrub_corrected;
  wire meta_high_scrub_corrected;
  wire features_scrub_ue;
  wire meta_low_scrub_ue;
  wire meta_high_scrub_ue;
  wire features_corrected;
  wire meta_low_corrected;
  wire meta_high_corrected;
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

  assign s_scrub_ready = (features_scrub_valid && features_scrub_ready) ||
      (meta_low_scrub_valid && meta_low_scrub_ready) ||
      (meta_high_scrub_valid && meta_high_scrub_ready) || (scrub_hole && init_done);
  assign scrub_rsp_valid = features_scrub_rsp_valid || meta_low_scrub_rsp_valid ||
      meta_high_scrub_rsp_valid || hole_s2_reg;
  assign scrub_rsp_corrected = features_scrub_corrected || meta_low_scrub_corrected ||
      meta_high_scrub_corrected;
  assign scrub_rsp_uncorrectable = features_scrub_ue || meta_low_scrub_ue || meta_high_scrub_ue;

  // The arrays flag a corrected word once per upset; every arrival rewrites its entry
  assign fn_corrected = {2'b00, features_corrected} + {2'b00, meta_low_corrected} +
      {2'b00, meta_high_corrected};
  assign fn_uncorrectable = {2'b00, rsp_features_uncorrectable} + {2'b00, meta_low_uncorrectable} +
      {2'b00, meta_high_uncorrectable};
  assign rsp_meta_uncorrectable = meta_low_uncorrectable || meta_high_uncorrectable;

  // ---- Storage arrays ----------------------------------------------------------------

  /* verilator lint_off PINCONNECTEMPTY */
  brn_ecc_ram_2p #(
      .DATA_W  (FEATURE_W),
      .DEPTH   (DEPTH),
      .ADDR_W  (PTR_W),
      .SCRUB_EN(1)
  ) u_features (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (features_init_done),
      .a_rd_en                (do_pop),
      .a_rd_addr              (read_ptr_reg),
      .a_rsp_valid            (rsp_valid),
      .a_rsp_data             (rsp_features),
      .a_rsp_corrected        (features_corrected),
      .a_rsp_uncorrectable    (rsp_features_uncorrectable),
      .s_wr_valid             (do_push),
      .s_wr_ready             (),
      .s_wr_addr              (write_ptr_reg),
      .s_wr_data              (push_features),
      .s_scrub_valid          (features_scrub_valid),
      .s_scrub_ready          (features_scrub_ready),
      .s_scrub_addr           (s_scrub_addr[PTR_W-1:0]),
      .scrub_rsp_valid        (features_scrub_rsp_valid),
      .scrub_rsp_addr         (),
      .scrub_rsp_corrected    (features_scrub_corrected),
      .scrub_rsp_uncorrectable(features_scrub_ue),
      .scrub_waiting          (),
      .scrub_urgent           (),
      .a_cs_active            (features_a_cs),
      .b_cs_active            (features_b_cs)
  );

  brn_ecc_ram_2p #(
      .DATA_W  (META_LOW_W),
      .DEPTH   (DEPTH),
      .ADDR_W  (PTR_W),
      .SCRUB_EN(1)
  ) u_meta_low (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (meta_low_init_done),
      .a_rd_en                (do_pop),
      .a_rd_addr              (read_ptr_reg),
      .a_rsp_valid            (),
      .a_rsp_data             (rsp_meta[META_LOW_W-1:0]),
      .a_rsp_corrected        (meta_low_corrected),
      .a_rsp_uncorrectable    (meta_low_uncorrectable),
      .s_wr_valid             (do_push),
      .s_wr_ready             (),
      .s_wr_addr              (write_ptr_reg),
      .s_wr_data              (push_meta[META_LOW_W-1:0]),
      .s_scrub_valid          (meta_low_scrub_valid),
      .s_scrub_ready          (meta_low_scrub_ready),
      .s_scrub_addr           (s_scrub_addr[PTR_W-1:0]),
      .scrub_rsp_valid        (meta_low_scrub_rsp_valid),
      .scrub_rsp_addr         (),
      .scrub_rsp_corrected    (meta_low_scrub_corrected),
      .scrub_rsp_uncorrectable(meta_low_scrub_ue),
      .scrub_waiting          (),
      .scrub_urgent           (),
      .a_cs_active            (meta_low_a_cs),
      .b_cs_active            (meta_low_b_cs)
  );

  brn_ecc_ram_2p #(
      .DATA_W  (META_HIGH_W),
      .DEPTH   (DEPTH),
      .ADDR_W  (PTR_W),
      .SCRUB_EN(1)
  ) u_meta_high (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (meta_high_init_done),
      .a_rd_en                (do_pop),
      .a_rd_addr              (read_ptr_reg),
      .a_rsp_valid            (),
      .a_rsp_data             (rsp_meta[META_W-1:META_LOW_W]),
      .a_rsp_corrected        (meta_high_corrected),
      .a_rsp_uncorrectable    (meta_high_uncorrectable),
      .s_wr_valid             (do_push),
      .s_wr_ready             (),
      .s_wr_addr              (write_ptr_reg),
      .s_wr_data              (push_meta[META_W-1:META_LOW_W]),
      .s_scrub_valid          (meta_high_scrub_valid),
      .s_scrub_ready          (meta_high_scrub_ready),
      .s_scrub_addr           (s_scrub_addr[PTR_W-1:0]),
      .scrub_rsp_valid        (meta_high_scrub_rsp_valid),
      .scrub_rsp_addr         (),
      .scrub_rsp_corrected    (meta_high_scrub_corrected),
      .scrub_rsp_uncorrectable(meta_high_scrub_ue),
      .scrub_waiting          (),
      .scrub_urgent           (),
      .a_cs_active            (meta_high_a_cs),
      .b_cs_active            (meta_high_b_cs)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign init_done = features_init_done && meta_low_init_done && meta_high_init_done;
  assign cs_active = features_a_cs || features_b_cs || meta_low_a_cs || meta_low_b_cs ||
      meta_high_a_cs || meta_high_b_cs;

endmodule
