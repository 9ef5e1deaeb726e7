// ============================================================================
// feat_formal.sv : proof harness, every event leaves the feature unit once
// ============================================================================

`include "brn_defs.vh"

module feat_formal (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_evt_valid,
    input logic [     `BRN_EVENT_W-1:0] s_evt_data,
    input logic                         m_feat_ready,
    input logic [`BRN_NUM_CHANNELS-1:0] chan_active,
    input logic                         cfg_wr_valid,
    input logic                         cfg_wr_bank,
    input logic [ `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input logic [  `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input logic [  `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    input logic                         scrub_valid,
    input logic [`BRN_SCRUB_ADDR_W-1:0] scrub_addr
);

  localparam int TAG_W = `BRN_TAG_W;
  localparam int ENTRY_W = `BRN_TAG_W + `BRN_NUM_CHANNELS;
  localparam int DEPTH = 3;

  // ---- Unit ------------------------------------------------------------------

  logic                        s_evt_ready;
  logic                        m_feat_valid;
  logic [`BRN_FEAT_LINK_W-1:0] m_feat_data;
  logic                        busy;

  brn_feat u_feat (
      .clk_free               (clk),
      .rst_n                  (rst_n),
      .gate_request           (1'b1),
      .init_done              (),
      .busy                   (busy),
      .s_evt_valid            (s_evt_valid),
      .s_evt_ready            (s_evt_ready),
      .s_evt_data             (s_evt_data),
      .m_feat_valid           (m_feat_valid),
      .m_feat_ready           (m_feat_ready),
      .m_feat_data            (m_feat_data),
      .m_feat_table_ue        (),
      .chan_active            (chan_active),
      .cfg_wr_valid           (cfg_wr_valid),
      .cfg_wr_ready           (),
      .cfg_wr_bank            (cfg_wr_bank),
      .cfg_wr_table           (cfg_wr_table),
      .cfg_wr_addr            (cfg_wr_addr),
      .cfg_wr_data            (cfg_wr_data),
      .s_scrub_valid          (scrub_valid),
      .s_scrub_ready          (),
      .s_scrub_addr           (scrub_addr),
      .scrub_rsp_valid        (),
      .scrub_rsp_corrected    (),
      .scrub_rsp_uncorrectable(),
      .fn_corrected           (),
      .fn_uncorrectable       (),
      .param_ue               ()
  );

  // ---- Reset in the first cycle ----------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ---- Tags in flight --------------------------------------------------------

  // Tags of the accepted events with the active mask of their accept tick, oldest first
  wire accepted = s_evt_valid && s_evt_ready;
  wire emitted = m_feat_valid && m_feat_ready;
  wire [ENTRY_W-1:0] accepted_tag = {chan_active, s_evt_data[TAG_W-1:0]};
  wire [ENTRY_W-1:0] emitted_tag = {
    m_feat_data[`BRN_FEAT_LINK_W-1-:`BRN_NUM_CHANNELS], m_feat_data[TAG_W-1:0]
  };

  logic [ENTRY_W-1:0] queue_reg[DEPTH+1];
  logic [2:0] count_reg;
  logic [ENTRY_W-1:0] queue_shifted[DEPTH+1];
  logic [2:0] count_shifted;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) queue_shifted[index] = queue_reg[index+1];
    queue_shifted[DEPTH] = queue_reg[DEPTH];
    count_shifted = count_reg - 3'(emitted);
    if (!emitted) queue_shifted = queue_reg;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) count_reg <= '0;
    else begin
      count_reg <= count_shifted + 3'(accepted);
      queue_reg <= queue_shifted;
      if (accepted) queue_reg[count_shifted] <= accepted_tag;
    end
  end

  // Every emitted event is the oldest one not yet emitted and carries its own mask,
  // none is emitted twice or without entering, and none is left behind once the unit
  // goes idle.
  always_comb begin
    if (started && rst_n) begin
      assert (count_reg <= 3'(DEPTH));
      if (emitted) assert (count_reg != 0 && emitted_tag == queue_reg[0]);
      if (!busy) assert (count_reg == 0);
    end
  end

  // An event reaches the output while a second one waits in the channel loop
  always_comb begin
    if (started && rst_n) cover (emitted && count_reg == 3'd2);
  end

  // ---- Induction helpers -----------------------------------------------------

  // An event is held in the channel loop, in the thermometer steps or in the output
  // register, and these hold the queued tags in order.
  wire loop_holds = u_feat.loop_state_reg != 2'd0;
  wire step_holds = u_feat.u_thermo.step_reg != 3'd0;
  wire out_holds = u_feat.u_thermo.out_valid_reg;
  wire [ENTRY_W-1:0] loop_tag = {u_feat.active_reg, u_feat.tag_reg};
  wire [ENTRY_W-1:0] step_tag = {u_feat.u_thermo.active_reg, u_feat.u_thermo.tag_reg};

  logic [ENTRY_W-1:0] held_tag[DEPTH];
  logic [2:0] held_count;

  always_comb begin
    held_count = '0;
    held_tag[0] = '0;
    held_tag[1] = '0;
    held_tag[2] = '0;
    if (out_holds) begin
      held_tag[held_count] = emitted_tag;
      held_count = held_count + 1'b1;
    end
    if (step_holds) begin
      held_tag[held_count] = step_tag;
      held_count = held_count + 1'b1;
    end
    if (loop_holds) begin
      held_tag[held_count] = loop_tag;
      held_count = held_count + 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (u_feat.loop_state_reg <= 2'd2);
      assert (u_feat.u_thermo.step_reg <= 3'd5);
      assert (count_reg == held_count);
      for (int index = 0; index < DEPTH; index++)
      if (index < held_count) assert (queue_reg[index] == held_tag[index]);
    end
  end

endmodule
