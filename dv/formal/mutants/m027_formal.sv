// ============================================================================
// m027_formal.sv : M027 mutant lane against the design's run flags
// ============================================================================

`include "brn_defs.vh"

module m027_formal (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic [           1:0] in_slot,
    input logic [          14:0] in_value,
    input logic                  in_trigger,
    input logic [`BRN_TAG_W-1:0] in_tag,
    input logic                  wr_valid,
    input logic                  wr_bank,
    input logic [           1:0] wr_word,
    input logic [          31:0] wr_data
);

  brn_shaper_lane_mutant u_mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (),
      .in_valid  (in_valid),
      .in_slot   (in_slot),
      .in_value  (in_value),
      .in_trigger(in_trigger),
      .in_tag    (in_tag),
      .wr_valid  (wr_valid),
      .wr_bank   (wr_bank),
      .wr_word   (wr_word),
      .wr_data   (wr_data),
      .ue_report (),
      .pk_valid  (),
      .pk_slot   (),
      .pk_tag    (),
      .pk_height (),
      .pk_pileup (),
      .pk_settle ()
  );

  // ---- Run flags of the design -----------------------------------------------

  // The three run flags as the design computes them, from the mutant's own inputs.
  // Only s3_run_reg reads the flags before it, so equal stage-3 flags leave every
  // other register and output of the two lanes equal.
  logic run1_reg;
  logic run2_reg;
  logic run3_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run1_reg <= 1'b0;
      run2_reg <= 1'b0;
      run3_reg <= 1'b0;
    end else begin
      run1_reg <= in_valid && u_mutant.init_done;
      run2_reg <= run1_reg;
      run3_reg <= run2_reg && u_mutant.table_rsp_valid;
    end
  end

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ---- Equivalence -----------------------------------------------------------

  // Read responses of the three setting memories start two ticks after a read
  wire read_started = u_mutant.u_table.u_table.g_mem[0].u_ram.a_stage1_reg &&
      u_mutant.u_table.u_table.g_mem[1].u_ram.a_stage1_reg &&
      u_mutant.u_table.u_table.g_mem[2].u_ram.a_stage1_reg;

  always_comb begin
    if (started) assert (run3_reg == u_mutant.s3_run_reg);
    if (started && run1_reg != u_mutant.s1_run_reg) assert (!read_started);
    if (started && run2_reg != u_mutant.s2_run_reg) assert (!u_mutant.table_rsp_valid);
  end

endmodule
