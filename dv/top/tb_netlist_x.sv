// ============================================================================
// tb_netlist_x.sv : netlist started from unknown state through reset
// ============================================================================

`timescale 1ns / 1ps
`include "brn_defs.vh"

module tb_netlist_x;

  // ---- Run lengths ----------------------------------------------------------

  localparam real HALF_PERIOD = 7.8125;
  localparam integer RESET_TICKS = 16;
  localparam integer CHECK_TICKS = 1024;
  localparam integer CONTROL_W = 3 + 2 + 2 + 2 + 1 + `BRN_NUM_RAILS + `BRN_NUM_CHANNELS + 1;

  // ---- Ports ----------------------------------------------------------------

  reg                                     clk;
  reg                                     rst_n;
  reg  [`BRN_NUM_LANES*`BRN_SAMPLE_W-1:0] adc_data;
  reg                                     adc_frame;
  reg  [                `BRN_SENSE_W-1:0] sense_data;
  reg  [                 `BRN_RAIL_W-1:0] sense_rail;
  reg                                     sense_strobe;
  reg                                     pps;
  wire                                    spi_sclk;
  wire                                    spi_cs_n;
  wire                                    spi_mosi;
  reg                                     spi_miso;
  reg                                     s_axil_awvalid;
  wire                                    s_axil_awready;
  reg  [                            11:0] s_axil_awaddr;
  reg                                     s_axil_wvalid;
  wire                                    s_axil_wready;
  reg  [                            31:0] s_axil_wdata;
  reg  [                             3:0] s_axil_wstrb;
  wire                                    s_axil_bvalid;
  reg                                     s_axil_bready;
  wire [                             1:0] s_axil_bresp;
  reg                                     s_axil_arvalid;
  wire                                    s_axil_arready;
  reg  [                            11:0] s_axil_araddr;
  wire                                    s_axil_rvalid;
  reg                                     s_axil_rready;
  wire [                            31:0] s_axil_rdata;
  wire [                             1:0] s_axil_rresp;
  wire                                    m_axis_tvalid;
  reg                                     m_axis_tready;
  wire [                            31:0] m_axis_tdata;
  wire                                    m_axis_tlast;
  wire [              `BRN_NUM_RAILS-1:0] rail_en;
  wire [           `BRN_NUM_CHANNELS-1:0] chan_en;
  wire                                    irq;

  brn_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_data      (adc_data),
      .adc_frame     (adc_frame),
      .sense_data    (sense_data),
      .sense_rail    (sense_rail),
      .sense_strobe  (sense_strobe),
      .pps           (pps),
      .spi_sclk      (spi_sclk),
      .spi_cs_n      (spi_cs_n),
      .spi_mosi      (spi_mosi),
      .spi_miso      (spi_miso),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .rail_en       (rail_en),
      .chan_en       (chan_en),
      .irq           (irq)
  );

  // ---- Control outputs ------------------------------------------------------

  // The outputs that the interface specification gives a value in reset, and
  // that value, in the same order.
  wire [CONTROL_W-1:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid,
    m_axis_tvalid,
    m_axis_tlast,
    spi_cs_n,
    spi_sclk,
    spi_mosi,
    rail_en,
    chan_en,
    irq
  };

  wire [CONTROL_W-1:0] control_in_reset = {
    3'b000, 2'b00, 2'b00, 1'b1, 2'b00, {`BRN_NUM_RAILS{1'b0}}, {`BRN_NUM_CHANNELS{1'b0}}, 1'b0
  };

  // ---- Clock ----------------------------------------------------------------

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = !clk;

  // ---- Stimulus and checks --------------------------------------------------

  integer tick;
  integer unknown_ticks;
  integer reset_wrong;

  initial begin
    rst_n          = 1'b0;
    adc_data       = {(`BRN_NUM_LANES * `BRN_SAMPLE_W) {1'b0}};
    adc_frame      = 1'b0;
    sense_data     = {`BRN_SENSE_W{1'b0}};
    sense_rail     = {`BRN_RAIL_W{1'b0}};
    sense_strobe   = 1'b0;
    pps            = 1'b0;
    spi_miso       = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = 12'h000;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = 32'h0000_0000;
    s_axil_wstrb   = 4'h0;
    s_axil_bready  = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 12'h000;
    s_axil_rready  = 1'b1;
    m_axis_tready  = 1'b1;
    unknown_ticks  = 0;
    reset_wrong    = 0;

    // reset from unknown state
    repeat (RESET_TICKS) @(posedge clk);
    #1;
    if (control !== control_in_reset) begin
      reset_wrong = 1;
      $error("control outputs in reset: %b, specified %b", control, control_in_reset);
    end

    // every tick after reset
    @(negedge clk);
    rst_n = 1'b1;
    for (tick = 0; tick < CHECK_TICKS; tick = tick + 1) begin
      @(posedge clk);
      #1;
      if ((^control) === 1'bx) begin
        unknown_ticks = unknown_ticks + 1;
        if (unknown_ticks <= 8) begin
          $error("tick %0d after reset: control outputs %b", tick, control);
        end
      end
    end

    if (unknown_ticks == 0 && reset_wrong == 0) begin
      $display("PASS netlist_x: %0d control outputs known in reset and for %0d ticks after it",
               CONTROL_W, CHECK_TICKS);
    end else begin
      $display("FAIL netlist_x: values in reset %0s, control outputs unknown in %0d of %0d ticks",
               reset_wrong ? "wrong" : "as specified", unknown_ticks, CHECK_TICKS);
    end
    $finish;
  end

endmodule
