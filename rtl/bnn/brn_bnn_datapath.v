// ============================================================================
// brn_bnn_datapath.v : XNOR-popcount lanes, hidden layers and class scores
// ============================================================================

`include "brn_defs.vh"

module brn_bnn_datapath (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      issue,
    input  wire [             8-1:0] issue_row,
    input  wire                      issue_event,
    input  wire [    `BRN_ROW_W-1:0] rsp_weights,
    input  wire [            64-1:0] rsp_thresholds,
    input  wire                      rsp_uncorrectable,
    input  wire                      load_features,
    input  wire [`BRN_FEATURE_W-1:0] features,
    output wire                      ram_stage_valid,
    output wire                      code_stage_valid,
    output wire                      ue_valid,
    output wire [             8-1:0] ue_row,
    output wire                      ue_event,
    output wire                      score_valid,
    output wire                      score_event,
    output wire [             3-1:0] score_row,
    output wire [4*`BRN_SCORE_W-1:0] score_values,
    output wire                      busy
);

  // ---- Sizes -----------------------------------------------------------------

  localparam ROW_W = `BRN_ROW_W;
  localparam GROUPS = 4;
  localparam GROUP_W = 128;
  localparam CHUNK_W = 16;
  localparam CHUNKS = ROW_W / CHUNK_W;
  localparam CHUNKS_PER_GROUP = GROUP_W / CHUNK_W;
  localparam CHUNK_COUNT_W = 5;
  localparam GROUP_COUNT_W = 8;
  localparam PAIR_COUNT_W = 9;
  localparam TH_W = `BRN_THRESH_W;
  localparam SCORE_W = `BRN_SCORE_W;
  localparam FEATURE_W = `BRN_FEATURE_W;
  localparam HIDDEN1_W = 256;
  localparam HIDDEN2_W = 128;
  localparam [7:0] LAYER2_FIRST = {`BRN_L2_FIRST_ROW};
  localparam [7:0] LAYER3_FIRST = {`BRN_L3_FIRST_ROW};

  // ---- Popcount helpers -------------------------------------------------------

  function [CHUNK_COUNT_W-1:0] popcount16;
    input [CHUNK_W-1:0] bits;
    reg [15:0] level1;
    reg [11:0] level2;
    reg [7:0] level3;
    integer index;
    begin
      for (index = 0; index < 8; index = index + 1)
      level1[2*index+:2] = {1'b0, bits[2*index]} + {1'b0, bits[2*index+1]};
      for (index = 0; index < 4; index = index + 1)
      level2[3*index+:3] = {1'b0, level1[4*index+:2]} + {1'b0, level1[4*index+2+:2]};
      for (index = 0; index < 2; index = index + 1)
      level3[4*index+:4] = {1'b0, level2[6*index+:3]} + {1'b0, level2[6*index+3+:3]};
      popcount16 = {1'b0, level3[3:0]} + {1'b0, level3[7:4]};
    end
  endfunction

  function [GROUP_COUNT_W-1:0] sum8;
    input [CHUNKS_PER_GROUP*CHUNK_COUNT_W-1:0] counts;
    reg [23:0] level1;
    reg [13:0] level2;
    integer index;
    begin
      for (index = 0; index < 4; index = index + 1)
      level1[6*index+:6] = {1'b0, counts[10*index+:5]} + {1'b0, counts[10*index+5+:5]};
      for (index = 0; index < 2; index = index + 1)
      level2[7*index+:7] = {1'b0, level1[12*index+:6]} + {1'b0, level1[12*index+6+:6]};
      sum8 = {1'b0, level2[6:0]} + {1'b0, level2[13:7]};
    end
  endfunction

  // ---- Row tags ---------------------------------------------------------------

  reg        ram_valid_reg;
  reg  [7:0] ram_row_reg;
  reg        ram_event_reg;
  reg        code_valid_reg;
  reg  [7:0] code_row_reg;
  reg        code_event_reg;
  reg        dec_valid_reg;
  reg  [7:0] dec_row_reg;
  reg        dec_event_reg;
  reg        dec_ue_reg;

  // An uncorrectable row stops its event, and the rows behind it are dropped
  wire       dec_kill = dec_valid_reg && dec_ue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_valid_reg  <= 1'b0;
      code_valid_reg <= 1'b0;
      dec_valid_reg  <= 1'b0;
    end else begin
      ram_valid_reg  <= issue;
      code_valid_reg <= ram_valid_reg && !dec_kill;
      dec_valid_reg  <= code_valid_reg && !dec_kill;
    end
  end

  // Row numbers and event numbers
  always @(posedge clk) begin
    ram_row_reg    <= issue_row;
    ram_event_reg  <= issue_event;
    code_row_reg   <= ram_row_reg;
    code_event_reg <= ram_event_reg;
  end

  // ---- Decoded row ------------------------------------------------------------

  reg [ROW_W-1:0] dec_weights_reg;
  reg [   64-1:0] dec_thresholds_reg;

  always @(posedge clk) begin
    if (code_valid_reg) begin
      dec_row_reg        <= code_row_reg;
      dec_event_reg      <= code_event_reg;
      dec_weights_reg    <= rsp_weights;
      dec_thresholds_reg <= rsp_thresholds;
      dec_ue_reg         <= rsp_uncorrectable;
    end
  end

  assign ram_stage_valid  = ram_valid_reg;
  assign code_stage_valid = code_valid_reg;
  assign ue_valid         = dec_kill;
  assign ue_row           = dec_row_reg;
  assign ue_event         = dec_event_reg;

  // ---- Layer inputs -------------------------------------------------------------

  reg [FEATURE_W-1:0] features_reg;
  reg [HIDDEN1_W-1:0] hidden1_reg;
  reg [HIDDEN2_W-1:0] hidden2_reg;
  reg [    ROW_W-1:0] layer_input;

  always @(posedge clk) begin
    if (load_features) features_reg <= features;
  end

  wire dec_layer1 = (dec_row_reg < LAYER2_FIRST);
  wire dec_layer2 = !dec_layer1 && (dec_row_reg < LAYER3_FIRST);

  // Input select
  always @* begin
    if (dec_layer1) layer_input = {features_reg, features_reg, features_reg, features_reg};
    else if (dec_layer2) layer_input = {hidden1_reg, hidden1_reg};
    else layer_input = {hidden2_reg, hidden2_reg, hidden2_reg, hidden2_reg};
  end

  // ---- Stage 1: XNOR and 16-bit counts ----------------------------------------

  wire [               ROW_W-1:0] agree = ~(layer_input ^ dec_weights_reg);
  reg                             count_valid_reg;
  reg  [                     7:0] count_row_reg;
  reg                             count_event_reg;
  reg  [                  64-1:0] count_thresholds_reg;
  reg  [CHUNKS*CHUNK_COUNT_W-1:0] chunk_count_reg;

  always @(posedge clk) begin
    if (!rst_n) count_valid_reg <= 1'b0;
    else count_valid_reg <= dec_valid_reg && !dec_ue_reg;
  end

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      always @(posedge clk) begin
        if (dec_valid_reg)
          chunk_count_reg[chunk*CHUNK_COUNT_W+:CHUNK_COUNT_W] <= popcount16(
              agree[chunk*CHUNK_W+:CHUNK_W]
          );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (dec_valid_reg) begin
      count_row_reg        <= dec_row_reg;
      count_event_reg      <= dec_event_reg;
      count_thresholds_reg <= dec_thresholds_reg;
    end
  end

  // ---- Stage 2: group sums ------------------------------------------------------

  localparam GROUP_SLICE_W = CHUNKS_PER_GROUP * CHUNK_COUNT_W;

  reg                            sum_valid_reg;
  reg [                     7:0] sum_row_reg;
  reg                            sum_event_reg;
  reg [                  64-1:0] sum_thresholds_reg;
  reg [GROUPS*GROUP_COUNT_W-1:0] group_count_reg;

  always @(posedge clk) begin
    if (!rst_n) sum_valid_reg <= 1'b0;
    else sum_valid_reg <= count_valid_reg;
  end

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      always @(posedge clk) begin
        if (count_valid_reg)
          group_count_reg[group*GROUP_COUNT_W+:GROUP_COUNT_W] <= sum8(
              chunk_count_reg[group*GROUP_SLICE_W+:GROUP_SLICE_W]
          );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (count_valid_reg) begin
      sum_row_reg        <= count_row_reg;
      sum_event_reg      <= count_event_reg;
      sum_thresholds_reg <= count_thresholds_reg;
    end
  end

  // ---- Stage 3: thresholds and scores -------------------------------------------

  wire                      sum_layer1 = (sum_row_reg < LAYER2_FIRST);
  wire                      sum_layer2 = !sum_layer1 && (sum_row_reg < LAYER3_FIRST);
  wire                      sum_layer3 = !sum_layer1 && !sum_layer2;

  wire [        GROUPS-1:0] neuron128;
  wire [               1:0] neuron256;
  wire [GROUPS*SCORE_W-1:0] class_score;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_neuron128
      wire [GROUP_COUNT_W-1:0] count = group_count_reg[group*GROUP_COUNT_W+:GROUP_COUNT_W];
      wire [TH_W-1:0] threshold = sum_thresholds_reg[group*TH_W+:TH_W];
      assign neuron128[group] = ({7'd0, count} >= threshold[TH_W-2:0]) ^ threshold[TH_W-1];
      assign class_score[group*SCORE_W+:SCORE_W] =
          {{(SCORE_W - TH_W) {threshold[TH_W-1]}}, threshold} +
          {{(SCORE_W - GROUP_COUNT_W) {1'b0}}, count};
    end

    for (group = 0; group < 2; group = group + 1) begin : g_neuron256
      wire [PAIR_COUNT_W-1:0] count =
          {1'b0, group_count_reg[2*group*GROUP_COUNT_W+:GROUP_COUNT_W]} +
          {1'b0, group_count_reg[(2*group+1)*GROUP_COUNT_W+:GROUP_COUNT_W]};
      wire [TH_W-1:0] threshold = sum_thresholds_reg[group*TH_W+:TH_W];
      assign neuron256[group] = ({6'd0, count} >= threshold[TH_W-2:0]) ^ threshold[TH_W-1];
    end
  endgenerate

  // Hidden registers
  genvar slot;
  generate
    for (slot = 0; slot < HIDDEN1_W / GROUPS; slot = slot + 1) begin : g_hidden1
      always @(posedge clk) begin
        if (sum_valid_reg && sum_layer1 && sum_row_reg[5:0] == slot)
          hidden1_reg[GROUPS*slot+:GROUPS] <= neuron128;
      end
    end

    for (slot = 0; slot < HIDDEN2_W / 2; slot = slot + 1) begin : g_hidden2
      always @(posedge clk) begin
        if (sum_valid_reg && sum_layer2 && sum_row_reg[5:0] == slot)
          hidden2_reg[2*slot+:2] <= neuron256;
      end
    end
  endgenerate

  reg                      score_valid_reg;
  reg                      score_event_reg;
  reg [               2:0] score_row_reg;
  reg [GROUPS*SCORE_W-1:0] score_values_reg;

  always @(posedge clk) begin
    if (!rst_n) score_valid_reg <= 1'b0;
    else score_valid_reg <= sum_valid_reg && sum_layer3;
  end

  always @(posedge clk) begin
    if (sum_valid_reg && sum_layer3) begin
      score_event_reg  <= sum_event_reg;
      score_row_reg    <= sum_row_reg[2:0];
      score_values_reg <= class_score;
    end
  end

  assign score_valid = score_valid_reg;
  assign score_event = score_event_reg;
  assign score_row = score_row_reg;
  assign score_values = score_values_reg;

  assign busy = ram_valid_reg || code_valid_reg || dec_valid_reg || count_valid_reg ||
      sum_valid_reg || score_valid_reg;

endmodule
