// ============================================================================
// brn_cfg_spi.v : SPI mode 0 master, one byte at a time
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct

module brn_cfg_spi (
    input  wire       clk,
    input  wire       clk_free,
    input  wire       tick_en,
    input  wire       rst_n,
    input  wire [3:0] spi_div,
    // Byte to send, with capture of the byte received meanwhile
    input  wire       s_byte_valid,
    output reg        s_byte_ready,
    input  wire [7:0] s_byte_data,
    input  wire       s_byte_capture,
    // Chip select release after the last byte of a command
    input  wire       s_release_valid,
    output reg        s_release_ready,
    // Received bytes of captured transfers
    output wire       rx_valid,
    output wire [7:0] rx_data,
    // Engine state
    output wire       selected,
    output wire       paused,
    output wire       inside_byte,
    output wire       sclk_low_next,
    output wire       recover,
    // Pins
    output wire       spi_sclk,
    output wire       spi_cs_n,
    output wire       spi_mosi,
    input  wire       spi_miso
);

  // ---- States -----------------------------------------------------------------

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_LOW = 3'd1;
  localparam [STATE_W-1:0] ST_HIGH = 3'd2;
  localparam [STATE_W-1:0] ST_PAUSE = 3'd3;
  localparam [STATE_W-1:0] ST_HOLD = 3'd4;

  // Chip select stays high for at least four SCLK periods between commands.
  localparam GAP_W = 4;
  localparam [GAP_W-1:0] GAP_HALVES = 4'd8;

  wire [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  wire [        3:0] div_reg;
  reg  [        3:0] div_next;
  wire [        3:0] phase_reg;
  reg  [        3:0] phase_next;
  wire [  GAP_W-1:0] gap_reg;
  reg  [  GAP_W-1:0] gap_next;
  wire [        2:0] bit_reg;
  reg  [        2:0] bit_next;
  wire               capture_reg;
  reg                capture_next;
  wire               sclk_reg;
  reg                sclk_next;
  wire               cs_n_reg;
  reg                cs_n_next;
  wire               mosi_reg;
  reg                mosi_next;
  wire               rx_valid_reg;
  reg                rx_valid_next;
  wire               recover_reg;
  reg                recover_next;
  wire [        7:0] tx_shift_reg;
  reg  [        7:0] tx_shift_next;
  reg  [        7:0] rx_shift_reg;
  reg  [        7:0] rx_shift_next;
  reg  [        7:0] rx_data_reg;
  reg  [        7:0] rx_data_next;

  wire               step = (phase_reg == 4'd0);
  wire [        7:0] rx_shifted = {rx_shift_reg[6:0], spi_miso};

  // ---- Handshakes -------------------------------------------------------------

  always @* begin
    s_byte_ready    = 1'b0;
    s_release_ready = 1'b0;
    case (state_reg)
      ST_IDLE: s_byte_ready = (gap_reg == GAP_HALVES);
      ST_HIGH: s_byte_ready = step && (bit_reg == 3'd0);
      ST_PAUSE: begin
        s_byte_ready    = 1'b1;
        s_release_ready = !s_byte_valid;
      end
      default: s_byte_ready = 1'b0;
    endcase
  end

  // ---- Next state -------------------------------------------------------------

  always @* begin
    state_next    = state_reg;
    div_next      = div_reg;
    phase_next    = step ? div_reg : phase_reg - 1'b1;
    gap_next      = gap_reg;
    bit_next      = bit_reg;
    capture_next  = capture_reg;
    sclk_next     = sclk_reg;
    cs_n_next     = cs_n_reg;
    mosi_next     = mosi_reg;
    rx_valid_next = 1'b0;
    recover_next  = 1'b0;
    tx_shift_next = tx_shift_reg;
    rx_shift_next = rx_shift_reg;
    rx_data_next  = rx_data_reg;

    case (state_reg)
      ST_IDLE: begin
        div_next = spi_div;
        if (step && gap_reg != GAP_HALVES) gap_next = gap_reg + 1'b1;
      end

      ST_LOW: begin
        if (step) begin
          sclk_next  = 1'b1;
          state_next = ST_HIGH;
        end
      end

      ST_HIGH: begin
        if (step) begin
          sclk_next     = 1'b0;
          rx_shift_next = rx_shifted;
          if (bit_reg != 3'd0) begin
            bit_next      = bit_reg - 1'b1;
            tx_shift_next = {tx_shift_reg[6:0], 1'b0};
            mosi_next     = tx_shift_reg[6];
            state_next    = ST_LOW;
          end else begin
            rx_valid_next = capture_reg;
            rx_data_next  = rx_shifted;
            mosi_next     = 1'b0;
            state_next    = ST_PAUSE;
          end
        end
      end

      ST_PAUSE: begin
        phase_next = div_reg;
        if (s_release_valid && !s_byte_valid) state_next = ST_HOLD;
      end

      ST_HOLD: begin
        if (step) begin
          cs_n_next  = 1'b1;
          gap_next   = {GAP_W{1'b0}};
          state_next = ST_IDLE;
        end
      end

      default: begin
        recover_next = 1'b1;
        sclk_next    = 1'b0;
        cs_n_next    = 1'b1;
        mosi_next    = 1'b0;
        gap_next     = {GAP_W{1'b0}};
        state_next   = ST_IDLE;
      end
    endcase

    // A byte taken at the end of the previous one keeps SCLK running without a gap.
    if (s_byte_valid && s_byte_ready) begin
      cs_n_next     = 1'b0;
      mosi_next     = s_byte_data[7];
      tx_shift_next = s_byte_data;
      capture_next  = s_byte_capture;
      bit_next      = 3'd7;
      phase_next    = (state_reg == ST_IDLE) ? spi_div : div_reg;
      state_next    = ST_LOW;
    end
  end

  // ---- Registers --------------------------------------------------------------

  // A slip of one SCLK edge or of the bit count would shift every later bit of the
  // command on the pins, and a flipped address bit could reach image B's slot, so the
  // byte engine is triplicated. The received bytes are covered by the CRCs instead.
  // The copies run on the free-running clock and take new values only in gated ticks,
  // so an upset copy is repaired while the gate is closed.
  localparam ENGINE_W = STATE_W + 4 + 4 + GAP_W + 3 + 1 + 1 + 1 + 1 + 1 + 1 + 8;
  localparam [ENGINE_W-1:0] ENGINE_RESET = {
    ST_IDLE, 4'd0, 4'd0, {GAP_W{1'b0}}, 3'd0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 8'd0
  };

  brn_tmr_reg #(
      .WIDTH      (ENGINE_W),
      .RESET_VALUE(ENGINE_RESET)
  ) u_engine (
      .clk(clk_free),
      .rst_n(rst_n),
      .we(tick_en),
      .wdata({
        state_next,
        div_next,
        phase_next,
        gap_next,
        bit_next,
        capture_next,
        sclk_next,
        cs_n_next,
        mosi_next,
        rx_valid_next,
        recover_next,
        tx_shift_next
      }),
      .q({
        state_reg,
        div_reg,
        phase_reg,
        gap_reg,
        bit_reg,
        capture_reg,
        sclk_reg,
        cs_n_reg,
        mosi_reg,
        rx_valid_reg,
        recover_reg,
        tx_shift_reg
      }),
      .mismatch()
  );

  always @(posedge clk) begin
    rx_shift_reg <= rx_shift_next;
    rx_data_reg  <= rx_data_next;
  end

  // ---- Outputs ----------------------------------------------------------------

  assign rx_valid = rx_valid_reg;
  assign rx_data = rx_data_reg;
  assign selected = !cs_n_reg;
  assign paused = (state_reg == ST_PAUSE);

  // Two ticks after this is seen, chip select still rises between the first and
  // the eighth rising edge of the byte.
  assign inside_byte = ((state_reg == ST_LOW) || (state_reg == ST_HIGH)) &&
      (bit_reg >= 3'd2) && (bit_reg <= 3'd6);
  assign sclk_low_next = !sclk_next;
  assign recover = recover_reg;
  assign spi_sclk = sclk_reg;
  assign spi_cs_n = cs_n_reg;
  assign spi_mosi = mosi_reg;

endmodule
