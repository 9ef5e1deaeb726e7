// ============================================================================
// brn_sys_axil.v : AXI4-Lite slave channels of the register file
// ============================================================================

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_axil #(
    parameter ADDR_W  = 12,
    parameter INDEX_W = 10
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               init_done,
    output wire               active,
    // AXI4-Lite slave
    input  wire               s_axil_awvalid,
    output wire               s_axil_awready,
    input  wire [ ADDR_W-1:0] s_axil_awaddr,
    input  wire               s_axil_wvalid,
    output wire               s_axil_wready,
    input  wire [       31:0] s_axil_wdata,
    input  wire [        3:0] s_axil_wstrb,
    output wire               s_axil_bvalid,
    input  wire               s_axil_bready,
    output wire [        1:0] s_axil_bresp,
    input  wire               s_axil_arvalid,
    output wire               s_axil_arready,
    input  wire [ ADDR_W-1:0] s_axil_araddr,
    output wire               s_axil_rvalid,
    input  wire               s_axil_rready,
    output wire [       31:0] s_axil_rdata,
    output wire [        1:0] s_axil_rresp,
    // Register file access
    output wire               wr_valid,
    output wire [INDEX_W-1:0] wr_index,
    output wire [       31:0] wr_data,
    output wire [        3:0] wr_strb,
    input  wire               wr_error,
    input  wire               wr_hold,
    output wire               rd_valid,
    output wire [INDEX_W-1:0] rd_index,
    input  wire [       31:0] rd_data,
    input  wire               rd_error,
    input  wire               rd_hold,
    // Illegal state seen, {read, write}
    output wire [        1:0] fsm_recover
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam WSTATE_W = 3;
  localparam [WSTATE_W-1:0] W_IDLE = 3'd0;
  localparam [WSTATE_W-1:0] W_ADDR = 3'd1;
  localparam [WSTATE_W-1:0] W_DATA = 3'd2;
  localparam [WSTATE_W-1:0] W_EXEC = 3'd3;
  localparam [WSTATE_W-1:0] W_RESP = 3'd4;

  localparam RSTATE_W = 2;
  localparam [RSTATE_W-1:0] R_IDLE = 2'd0;
  localparam [RSTATE_W-1:0] R_EXEC = 2'd1;
  localparam [RSTATE_W-1:0] R_RESP = 2'd2;

  // Byte address bits 1:0 are ignored
  wire unused_addr_bits = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // ---- Ready after initialization -----------------------------------------

  // Triplicated, because a flip to 0 would keep the bus from answering
  wire active_q;
  wire active_next = active_q || init_done;

  brn_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_active (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (active_next),
      .q       (active_q),
      .mismatch()
  );

  assign active = active_q;

  // ---- Write channel ----------------------------------------------------------

  // State is triplicated, because a flip into W_EXEC would replay a stale write.
  wire [WSTATE_W-1:0] w_state;
  reg  [WSTATE_W-1:0] w_state_next;
  reg                 w_recover;

  wire                aw_fire = s_axil_awvalid && s_axil_awready;
  wire                w_fire = s_axil_wvalid && s_axil_wready;
  wire                b_fire = s_axil_bvalid && s_axil_bready;

  always @* begin
    w_state_next = w_state;
    w_recover    = 1'b0;
    case (w_state)
      W_IDLE: begin
        if (aw_fire && w_fire) w_state_next = W_EXEC;
        else if (aw_fire) w_state_next = W_ADDR;
        else if (w_fire) w_state_next = W_DATA;
      end
      W_ADDR: begin
        if (w_fire) w_state_next = W_EXEC;
      end
      W_DATA: begin
        if (aw_fire) w_state_next = W_EXEC;
      end
      W_EXEC: begin
        if (!wr_hold) w_state_next = W_RESP;
      end
      W_RESP: begin
        if (b_fire) w_state_next = W_IDLE;
      end
      default: begin
        w_state_next = W_IDLE;
        w_recover    = 1'b1;
      end
    endcase
  end

  brn_tmr_reg #(
      .WIDTH      (WSTATE_W),
      .RESET_VALUE(W_IDLE)
  ) u_w_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (w_state_next),
      .q       (w_state),
      .mismatch()
  );

  // The write address and data are triplicated too, because one flip there could
  // turn a register write into a command or a counter clear.
  wire [INDEX_W-1:0] aw_index_q;
  wire [       31:0] w_data_q;
  wire [        3:0] w_strb_q;
  reg  [        1:0] bresp_reg;

  brn_tmr_reg #(
      .WIDTH      (INDEX_W),
      .RESET_VALUE({INDEX_W{1'b0}})
  ) u_aw_index (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (aw_fire),
      .wdata   (s_axil_awaddr[ADDR_W-1:2]),
      .q       (aw_index_q),
      .mismatch()
  );

  brn_tmr_reg #(
      .WIDTH      (36),
      .RESET_VALUE(36'd0)
  ) u_w_data (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (w_fire),
      .wdata   ({s_axil_wstrb, s_axil_wdata}),
      .q       ({w_strb_q, w_data_q}),
      .mismatch()
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      bresp_reg <= RESP_OKAY;
    end else if (w_state == W_EXEC) begin
      bresp_reg <= wr_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign s_axil_awready = active_q && (w_state == W_IDLE || w_state == W_DATA);
  assign s_axil_wready  = active_q && (w_state == W_IDLE || w_state == W_ADDR);
  assign s_axil_bvalid  = w_state == W_RESP;
  assign s_axil_bresp   = bresp_reg;

  assign wr_valid       = w_state == W_EXEC;
  assign wr_index       = aw_index_q;
  assign wr_data        = w_data_q;
  assign wr_strb        = w_strb_q;

  // ---- Read channel -----------------------------------------------------------

  wire [RSTATE_W-1:0] r_state;
  reg  [RSTATE_W-1:0] r_state_next;
  reg                 r_recover;

  wire                ar_fire = s_axil_arvalid && s_axil_arready;
  wire                r_fire = s_axil_rvalid && s_axil_rready;

  always @* begin
    r_state_next = r_state;
    r_recover    = 1'b0;
    case (r_state)
      R_IDLE: begin
        if (ar_fire) r_state_next = R_EXEC;
      end
      R_EXEC: begin
        if (!rd_hold) r_state_next = R_RESP;
      end
      R_RESP: begin
        if (r_fire) r_state_next = R_IDLE;
      end
      default: begin
        r_state_next = R_IDLE;
        r_recover    = 1'b1;
      end
    endcase
  end

  brn_tmr_reg #(
      .WIDTH      (RSTATE_W),
      .RESET_VALUE(R_IDLE)
  ) u_r_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (r_state_next),
      .q       (r_state),
      .mismatch()
  );

  reg [INDEX_W-1:0] ar_index_reg;
  reg [       31:0] rdata_reg;
  reg [        1:0] rresp_reg;

  always @(posedge clk) begin
    if (ar_fire) ar_index_reg <= s_axil_araddr[ADDR_W-1:2];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 32'd0;
      rresp_reg <= RESP_OKAY;
    end else if (r_state == R_EXEC) begin
      rdata_reg <= rd_error ? 32'd0 : rd_data;
      rresp_reg <= rd_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign s_axil_arready = active_q && r_state == R_IDLE;
  assign s_axil_rvalid  = r_state == R_RESP;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  assign rd_valid       = r_state == R_EXEC;
  assign rd_index       = ar_index_reg;

  assign fsm_recover    = {r_recover, w_recover};

endmodule
