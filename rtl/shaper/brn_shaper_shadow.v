// ============================================================================
// brn_shaper_shadow.v : shadow compare of the filter stage registers
// ============================================================================

module brn_shaper_shadow #(
    parameter S4_DATA_W  = 8,
    parameter S6_DATA_W  = 8,
    parameter S7_DATA_W  = 8,
    parameter S8_DATA_W  = 8,
    parameter S9_DATA_W  = 8,
    parameter S10_DATA_W = 8
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // Data registers and their inputs, by stage
    input  wire [ S4_DATA_W-1:0] s4_data_next,
    input  wire [ S4_DATA_W-1:0] s4_data,
    input  wire [ S4_DATA_W-1:0] s5_data,
    input  wire [ S6_DATA_W-1:0] s6_data_next,
    input  wire [ S6_DATA_W-1:0] s6_data,
    input  wire [ S7_DATA_W-1:0] s7_data_next,
    input  wire [ S7_DATA_W-1:0] s7_data,
    input  wire [ S8_DATA_W-1:0] s8_data_next,
    input  wire [ S8_DATA_W-1:0] s8_data,
    input  wire [ S9_DATA_W-1:0] s9_data_next,
    input  wire [ S9_DATA_W-1:0] s9_data,
    input  wire [S10_DATA_W-1:0] s10_data_next,
    input  wire [S10_DATA_W-1:0] s10_data,
    // Select registers: run and slot of stages 4 to 9, write masks of 7 and 10,
    // forward flags of 6 and 9
    input  wire [           5:0] run_next,
    input  wire [           5:0] run,
    input  wire [          11:0] slot_next,
    input  wire [          11:0] slot,
    input  wire [           7:0] write_next,
    input  wire [           7:0] write,
    input  wire [           1:0] forward_next,
    input  wire [           1:0] forward,
    // Channels to restart, two ticks after the mismatch
    output wire [           3:0] upset_channels,
    output wire                  upset_seen
);

  localparam CHANNELS = 4;
  localparam STAGES = 6;

  // ---- Shadows ---------------------------------------------------------------------

  // The shadows must survive synthesis as separate flops, or a tool would merge each
  // with its original because both load the same input
  (* keep = "true", dont_touch = "true" *)
  reg [ S4_DATA_W-1:0] s4_shadow_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [ S4_DATA_W-1:0] s5_shadow_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [ S6_DATA_W-1:0] s6_shadow_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [ S7_DATA_W-1:0] s7_shadow_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [ S8_DATA_W-1:0] s8_shadow_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [ S9_DATA_W-1:0] s9_shadow_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [S10_DATA_W-1:0] s10_shadow_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [    STAGES-1:0] run_shadow_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [  2*STAGES-1:0] slot_shadow_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [           7:0] write_shadow_reg;
  (* keep = "true", dont_touch = "true" *)
  reg [           1:0] forward_shadow_reg;

  always @(posedge clk) begin
    s4_shadow_reg   <= s4_data_next;
    s5_shadow_reg   <= s4_data;
    s6_shadow_reg   <= s6_data_next;
    s7_shadow_reg   <= s7_data_next;
    s8_shadow_reg   <= s8_data_next;
    s9_shadow_reg   <= s9_data_next;
    s10_shadow_reg  <= s10_data_next;
    slot_shadow_reg <= slot_next;
  end

  // Run, write and forward flags are reset with their originals
  always @(posedge clk) begin
    if (!rst_n) begin
      run_shadow_reg     <= {STAGES{1'b0}};
      write_shadow_reg   <= 8'd0;
      forward_shadow_reg <= 2'd0;
    end else begin
      run_shadow_reg     <= run_next;
      write_shadow_reg   <= write_next;
      forward_shadow_reg <= forward_next;
    end
  end

  // ---- Compare -----------------------------------------------------------------------

  wire [STAGES-1:0] data_upset = {
    s9_data != s9_shadow_reg,
    s8_data != s8_shadow_reg,
    s7_data != s7_shadow_reg,
    s6_data != s6_shadow_reg,
    s5_data != s5_shadow_reg,
    s4_data != s4_shadow_reg
  };
  wire s10_data_upset = (s10_data != s10_shadow_reg);

  // A slot is compared only while its stage runs, because it is not reset
  reg [STAGES-1:0] slot_upset;
  reg [CHANNELS-1:0] stage_channels[0:STAGES-1];
  integer stage;

  always @* begin
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      slot_upset[stage]     = run[stage] && (slot[2*stage+:2] != slot_shadow_reg[2*stage+:2]);
      stage_channels[stage] = {{(CHANNELS - 1) {1'b0}}, run[stage]} << slot[2*stage+:2];
    end
  end

  wire select_upset = (run != run_shadow_reg) || (slot_upset != {STAGES{1'b0}}) ||
      (write != write_shadow_reg) || (forward != forward_shadow_reg);

  // ---- Flagged channels ----------------------------------------------------------------

  // The compares are registered with the channel of each stage, and the flagged channels
  // are formed in the next tick
  reg select_upset_reg;
  reg [STAGES-1:0] data_upset_reg;
  reg s10_data_upset_reg;
  reg [CHANNELS-1:0] stage_channels_reg[0:STAGES-1];
  reg [CHANNELS-1:0] s10_channels_reg;
  reg [CHANNELS-1:0] channels;
  reg [CHANNELS-1:0] upset_reg;
  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_upset_reg   <= 1'b0;
      data_upset_reg     <= {STAGES{1'b0}};
      s10_data_upset_reg <= 1'b0;
    end else begin
      select_upset_reg   <= select_upset;
      data_upset_reg     <= data_upset;
      s10_data_upset_reg <= s10_data_upset;
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < STAGES; index = index + 1)
    stage_channels_reg[index] <= stage_channels[index];
    s10_channels_reg <= write[7:4];
  end

  always @* begin
    channels = s10_data_upset_reg ? s10_channels_reg : {CHANNELS{1'b0}};
    for (index = 0; index < STAGES; index = index + 1)
    if (data_upset_reg[index]) channels = channels | stage_channels_reg[index];
    if (select_upset_reg) channels = {CHANNELS{1'b1}};
  end

  always @(posedge clk) begin
    if (!rst_n) upset_reg <= {CHANNELS{1'b0}};
    else upset_reg <= channels;
  end

  assign upset_channels = upset_reg;
  assign upset_seen = select_upset || (data_upset != {STAGES{1'b0}}) || s10_data_upset ||
      select_upset_reg || (data_upset_reg != {STAGES{1'b0}}) || s10_data_upset_reg;

endmodule
