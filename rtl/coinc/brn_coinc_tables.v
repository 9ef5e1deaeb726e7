// ============================================================================
// brn_coinc_tables.v : WINDOW and RULE tables of both banks
// ============================================================================

`include "brn_defs.vh"

module brn_coinc_tables (
    input  wire                            clk,
    input  wire                            rst_n,
    output wire                            init_done,
    output wire                            rule_ready,
    input  wire                            cfg_wr_valid,
    output wire                            cfg_wr_ready,
    input  wire                            cfg_wr_bank,
    input  wire [    `BRN_CFG_TABLE_W-1:0] cfg_wr_table,
    input  wire [     `BRN_CFG_ADDR_W-1:0] cfg_wr_addr,
    input  wire [     `BRN_CFG_DATA_W-1:0] cfg_wr_data,
    output wire [2*`BRN_NUM_LAYERS*12-1:0] window_flat,
    output wire [                    23:0] wmax_flat,
    output wire [                     1:0] bank_ue,
    output wire                            window_ue_event,
    input  wire                            rule_rd_en,
    input  wire [                     2:0] rule_rd_addr,
    output wire                            rule_rsp_valid,
    output wire [                    31:0] rule_rsp_data,
    output wire                            rule_rsp_ue,
    // Scrub client and error reports
    input  wire                            s_scrub_valid,
    output wire                            s_scrub_ready,
    input  wire [   `BRN_SCRUB_ADDR_W-1:0] s_scrub_addr,
    output wire                            scrub_rsp_valid,
    output wire                            scrub_rsp_corrected,
    output wire                            scrub_rsp_uncorrectable,
    output wire [    `BRN_ERR_COUNT_W-1:0] fn_corrected,
    output wire [    `BRN_ERR_COUNT_W-1:0] fn_uncorrectable,
    output wire [                     1:0] param_ue
);

  localparam WINDOW_W = 12;
  localparam NUM_LAYERS = `BRN_NUM_LAYERS;
  localparam NUM_ENTRIES = 2 * NUM_LAYERS;
  localparam [2:0] LAST_LAYER = NUM_LAYERS - 1;

  // ---- Configuration writes ------------------------------------------------

  wire window_wr_ready;
  wire rule_wr_ready;
  wire is_window = (cfg_wr_table == `BRN_TABLE_WINDOW);
  wire is_rule = (cfg_wr_table == `BRN_TABLE_RULE);

  // Words past the table end are taken and dropped, so the engine never stalls
  wire window_addr_ok = (cfg_wr_addr[`BRN_CFG_ADDR_W-1:3] == {(`BRN_CFG_ADDR_W - 3) {1'b0}});
  wire rule_addr_ok = (cfg_wr_addr[`BRN_CFG_ADDR_W-1:2] == {(`BRN_CFG_ADDR_W - 2) {1'b0}});
  wire window_wr_valid = cfg_wr_valid && is_window && window_addr_ok;
  wire rule_wr_valid = cfg_wr_valid && is_rule && rule_addr_ok;

  assign cfg_wr_ready = rst_n && ((is_window && window_wr_ready) || (is_rule && rule_wr_ready));

  // ---- Window memory and sweep ---------------------------------------------

  wire                window_init_done;
  wire                window_rsp_valid;
  wire [WINDOW_W-1:0] window_rsp_data;
  wire                window_rsp_ue;
  reg  [         2:0] sweep_layer_reg;
  reg                 sweep_bank_reg;
  reg  [         3:0] sweep_d1_reg;
  reg  [         3:0] sweep_d2_reg;

  // The match reads every window of both banks every tick, so a flop copy is
  // kept and refreshed from the protected memory, one word a tick.
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_layer_reg <= 3'd0;
      sweep_bank_reg  <= 1'b0;
    end else if (window_init_done) begin
      if (sweep_layer_reg == LAST_LAYER) begin
        sweep_layer_reg <= 3'd0;
        sweep_bank_reg  <= !sweep_bank_reg;
      end else begin
        sweep_layer_reg <= sweep_layer_reg + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    sweep_d1_reg <= {sweep_bank_reg, sweep_layer_reg};
    sweep_d2_reg <= sweep_d1_reg;
  end

  localparam COUNT_W = `BRN_ERR_COUNT_W;

  wire [        1:0] scrub_ready;
  wire [        1:0] scrub_valid;
  wire [        1:0] scrub_corrected;
  wire [        1:0] scrub_ue;
  wire [COUNT_W-1:0] window_fn_corrected;
  wire [COUNT_W-1:0] window_fn_ue;
  wire [COUNT_W-1:0] rule_fn_corrected;
  wire [COUNT_W-1:0] rule_fn_ue;
  wire [        1:0] window_param_ue;
  wire [        1:0] rule_param_ue;

  // Word a of the client is WINDOW word a below 16 and RULE word a - 16 from 16 to 23
  /* verilator lint_off PINCONNECTEMPTY */
  brn_table_2bank #(
      .MEMS        (1),
      .MEM_W       (1),
      .DEPTH       (16),
      .ADDR_W      (4),
      .DATA_W      (WINDOW_W),
      .SCRUB_BASE  (0),
      .HOLE_OWNER  (0),
      .SCRUB_WORDS (24),
      .SCRUB_ADDR_W(`BRN_SCRUB_ADDR_W),
      .COUNT_W     (`BRN_ERR_COUNT_W),
      .MAX_WAIT    (`BRN_SCRUB_MAX_WAIT)
  ) u_window_ram (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (window_init_done),
      .rd_en                  (window_init_done),
      .rd_addr                ({sweep_bank_reg, sweep_layer_reg}),
      .rsp_valid              (window_rsp_valid),
      .rsp_data               (window_rsp_data),
      .rsp_ue                 (window_rsp_ue),
      .wr_valid               (window_wr_valid),
      .wr_ready               (window_wr_ready),
      .wr_mem                 (1'b0),
      .wr_addr                ({cfg_wr_bank, cfg_wr_addr[2:0]}),
      .wr_data                (cfg_wr_data[WINDOW_W-1:0]),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (scrub_ready[0]),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_valid[0]),
      .scrub_rsp_corrected    (scrub_corrected[0]),
      .scrub_rsp_uncorrectable(scrub_ue[0]),
      .fn_corrected           (window_fn_corrected),
      .fn_uncorrectable       (window_fn_ue),
      .ue_report              (),
      .param_ue               (window_param_ue)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---- Window copy ---------------------------------------------------------

  reg  [WINDOW_W-1:0] window_reg   [0:NUM_ENTRIES-1];
  reg  [NUM_ENTRIES-1:0] window_ue_reg;
  wire [NUM_ENTRIES-1:0] entry_hit;

  genvar entry;
  generate
    for (entry = 0; entry < NUM_ENTRIES; entry = entry + 1) begin : g_entry
      localparam integer ENTRY_BANK = entry / NUM_LAYERS;
      localparam integer ENTRY_LAYER = entry % NUM_LAYERS;

      assign entry_hit[entry] = window_rsp_valid &&
          (sweep_d2_reg == {ENTRY_BANK[0], ENTRY_LAYER[2:0]});

      always @(posedge clk) begin
        if (!rst_n) begin
          window_reg[entry]    <= {WINDOW_W{1'b0}};
          window_ue_reg[entry] <= 1'b0;
        end else if (entry_hit[entry]) begin
          window_reg[entry]    <= window_rsp_data;
          window_ue_reg[entry] <= window_rsp_ue;
        end
      end

      assign window_flat[entry*WINDOW_W+:WINDOW_W] = window_reg[entry];
    end
  endgenerate

  // Logged once when a word turns bad, not on every sweep that finds it bad
  assign window_ue_event = window_rsp_ue && |(entry_hit & ~window_ue_reg);
  assign bank_ue[0] = |window_ue_reg[NUM_LAYERS-1:0];
  assign bank_ue[1] = |window_ue_reg[NUM_ENTRIES-1:NUM_LAYERS];

  // ---- Largest window of each bank -----------------------------------------

  reg [WINDOW_W-1:0] pair_max_reg[0:5];
  reg [WINDOW_W-1:0] wmax_reg    [0:1];

  function [WINDOW_W-1:0] larger;
    input [WINDOW_W-1:0] first;
    input [WINDOW_W-1:0] second;
    begin
      larger = (first >= second) ? first : second;
    end
  endfunction

  genvar pair;
  generate
    for (pair = 0; pair < 6; pair = pair + 1) begin : g_pair
      always @(posedge clk) begin
        if (!rst_n) pair_max_reg[pair] <= {WINDOW_W{1'b0}};
        else pair_max_reg[pair] <= larger(window_reg[2*pair], window_reg[2*pair+1]);
      end
    end
  endgenerate

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire [WINDOW_W-1:0] first = pair_max_reg[3*bank];
      wire [WINDOW_W-1:0] second = pair_max_reg[3*bank+1];
      wire [WINDOW_W-1:0] third = pair_max_reg[3*bank+2];
      wire first_wins = (first >= second) && (first >= third);
      wire second_wins = (second >= third);

      always @(posedge clk) begin
        if (!rst_n) wmax_reg[bank] <= {WINDOW_W{1'b0}};
        else if (first_wins) wmax_reg[bank] <= first;
        else if (second_wins) wmax_reg[bank] <= second;
        else wmax_reg[bank] <= third;
      end

      assign wmax_flat[bank*WINDOW_W+:WINDOW_W] = wmax_reg[bank];
    end
  endgenerate

  // ---- Rule memory ---------------------------------------------------------

  wire rule_init_done;

  /* verilator lint_off PINCONNECTEMPTY */
  brn_table_2bank #(
      .MEMS        (1),
      .MEM_W       (1),
      .DEPTH       (8),
      .ADDR_W      (3),
      .DATA_W      (`BRN_CFG_DATA_W),
      .SCRUB_BASE  (16),
      .HOLE_OWNER  (1),
      .SCRUB_WORDS (24),
      .SCRUB_ADDR_W(`BRN_SCRUB_ADDR_W),
      .COUNT_W     (`BRN_ERR_COUNT_W),
      .MAX_WAIT    (`BRN_SCRUB_MAX_WAIT)
  ) u_rule_ram (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (rule_init_done),
      .rd_en                  (rule_rd_en),
      .rd_addr                (rule_rd_addr),
      .rsp_valid              (rule_rsp_valid),
      .rsp_data               (rule_rsp_data),
      .rsp_ue                 (rule_rsp_ue),
      .wr_valid               (rule_wr_valid),
      .wr_ready               (rule_wr_ready),
      .wr_mem                 (1'b0),
      .wr_addr                ({cfg_wr_bank, cfg_wr_addr[1:0]}),
      .wr_data                (cfg_wr_data),
      .s_scrub_valid          (s_scrub_valid),
      .s_scrub_ready          (scrub_ready[1]),
      .s_scrub_addr           (s_scrub_addr),
      .scrub_rsp_valid        (scrub_valid[1]),
      .scrub_rsp_corrected    (scrub_corrected[1]),
      .scrub_rsp_uncorrectable(scrub_ue[1]),
      .fn_corrected           (rule_fn_corrected),
      .fn_uncorrectable       (rule_fn_ue),
      .ue_report              (),
      .param_ue               (rule_param_ue)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Only one of the two answers a scrub request, and each counts at most one read a tick
  assign s_scrub_ready           = |scrub_ready;
  assign scrub_rsp_valid         = |scrub_valid;
  assign scrub_rsp_corrected     = |scrub_corrected;
  assign scrub_rsp_uncorrectable = |scrub_ue;
  assign fn_corrected            = window_fn_corrected + rule_fn_corrected;
  assign fn_uncorrectable        = window_fn_ue + rule_fn_ue;
  assign param_ue                = window_param_ue | rule_param_ue;

  assign rule_ready              = rule_init_done;
  assign init_done               = window_init_done && rule_init_done;

endmodule
