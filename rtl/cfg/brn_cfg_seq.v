// ============================================================================
// brn_cfg_seq.v : flash command sequencer with status polling
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct

module brn_cfg_seq (
    input  wire        clk,
    input  wire        clk_free,
    input  wire        tick_en,
    input  wire        rst_n,
    input  wire [15:0] flash_timeout,
    // Read request
    input  wire        s_req_valid,
    output wire        s_req_ready,
    input  wire [ 1:0] s_req_op,
    input  wire [23:0] s_req_addr,
    input  wire [16:0] s_req_count,
    input  wire        abort,
    input  wire        fill,
    // Program data
    input  wire        s_tx_valid,
    output wire        s_tx_ready,
    input  wire [ 7:0] s_tx_data,
    // Read data
    output wire        m_data_valid,
    input  wire        m_data_ready,
    output wire [ 7:0] m_data,
    // Completion
    output wire        done_valid,
    output wire        done_timeout,
    output wire        idle,
    output wire        writing,
    output wire        recover,
    // Byte engine
    output reg         m_byte_valid,
    input  wire        m_byte_ready,
    output reg  [ 7:0] m_byte_data,
    output reg         m_byte_capture,
    output reg         m_release_valid,
    input  wire        m_release_ready,
    input  wire        rx_valid,
    input  wire [ 7:0] rx_data,
    input  wire        engine_selected,
    input  wire        engine_paused
);

  // ---- Operations and states ---------------------------------------------------

  localparam [1:0] OP_READ = 2'd0;
  localparam [1:0] OP_ERASE = 2'd1;
  localparam [1:0] OP_PROGRAM = 2'd2;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_POLL_CMD = 4'd1;
  localparam [STATE_W-1:0] ST_POLL_BYTE = 4'd2;
  localparam [STATE_W-1:0] ST_POLL_WAIT = 4'd3;
  localparam [STATE_W-1:0] ST_POLL_END = 4'd4;
  localparam [STATE_W-1:0] ST_CMD = 4'd5;
  localparam [STATE_W-1:0] ST_ADDR = 4'd6;
  localparam [STATE_W-1:0] ST_DATA = 4'd7;
  localparam [STATE_W-1:0] ST_END = 4'd8;
  localparam [STATE_W-1:0] ST_FLUSH = 4'd9;
  localparam [STATE_W-1:0] ST_DONE = 4'd10;
  localparam [STATE_W-1:0] ST_WREN = 4'd11;
  localparam [STATE_W-1:0] ST_WREN_END = 4'd12;
  localparam [STATE_W-1:0] ST_WDATA = 4'd13;
  localparam [STATE_W-1:0] ST_WEND = 4'd14;

  localparam [7:0] DUMMY = 8'h00;

  // ---- Status poll time-out ---------------------------------------------------

  reg  [       15:0] prescale_reg;
  reg  [       15:0] units_reg;
  reg  [       15:0] limit_reg;
  wire               expired = (units_reg >= limit_reg);

  // ---- Sequencer state --------------------------------------------------------

  wire [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  wire [       23:0] addr_reg;
  reg  [       23:0] addr_next;
  wire [       16:0] remain_reg;
  reg  [       16:0] remain_next;
  wire [        1:0] op_reg;
  reg  [        1:0] op_next;
  wire               written_reg;
  reg                written_next;
  wire [        1:0] addr_byte_reg;
  reg  [        1:0] addr_byte_next;
  wire [        1:0] pending_reg;
  reg  [        1:0] pending_next;
  wire               wip_reg;
  reg                wip_next;
  wire               abort_reg;
  reg                abort_next;
  wire               timeout_reg;
  reg                timeout_next;
  wire               done_reg;
  reg                done_next;
  wire               recover_reg;
  reg                recover_next;

  wire               fifo_in_ready;
  wire               fifo_out_valid;
  wire [        1:0] fifo_count;
  wire               flushing = (state_reg == ST_FLUSH);
  wire               req_fire = s_req_valid && (state_reg == ST_IDLE);
  wire               write_op = (op_reg != OP_READ);
  wire               byte_fire = m_byte_valid && m_byte_ready;
  wire               data_rx = rx_valid && (state_reg != ST_POLL_WAIT);

  // Bytes held or on the way never exceed the two FIFO words.
  wire [        2:0] credit_used = {1'b0, fifo_count} + {1'b0, pending_reg};
  wire               credit = (credit_used < 3'd2) && fifo_in_ready;

  // ---- Engine requests --------------------------------------------------------

  always @* begin
    m_byte_valid    = 1'b0;
    m_byte_data     = DUMMY;
    m_byte_capture  = 1'b0;
    m_release_valid = 1'b0;

    case (state_reg)
      ST_POLL_CMD: begin
        m_byte_valid = !abort_reg;
        m_byte_data  = `BRN_SPI_READ_STATUS;
      end

      ST_POLL_BYTE: begin
        m_byte_valid   = 1'b1;
        m_byte_capture = 1'b1;
      end

      ST_POLL_END: m_release_valid = 1'b1;

      ST_CMD: begin
        m_byte_valid = !abort_reg;
        case (op_reg)
          OP_ERASE:   m_byte_data = `BRN_SPI_SECTOR_ERASE;
          OP_PROGRAM: m_byte_data = `BRN_SPI_PAGE_PROGRAM;
          default:    m_byte_data = `BRN_SPI_READ;
        endcase
      end

      ST_WREN: begin
        m_byte_valid = 1'b1;
        m_byte_data  = `BRN_SPI_WRITE_ENABLE;
      end

      ST_WREN_END: m_release_valid = 1'b1;

      // Filler bytes keep SCLK running while a restart waits to cut the command.
      ST_WDATA: begin
        m_byte_valid = (s_tx_valid || fill) && remain_reg != 17'd0;
        m_byte_data  = s_tx_valid ? s_tx_data : 8'hFF;
      end

      ST_WEND: m_release_valid = 1'b1;

      ST_ADDR: begin
        m_byte_valid = 1'b1;
        case (addr_byte_reg)
          2'd0:    m_byte_data = addr_reg[23:16];
          2'd1:    m_byte_data = addr_reg[15:8];
          default: m_byte_data = addr_reg[7:0];
        endcase
      end

      ST_DATA: begin
        m_byte_valid   = !abort_reg && remain_reg != 17'd0 && credit;
        m_byte_capture = 1'b1;
      end

      ST_END: m_release_valid = engine_paused;

      default: begin
        m_byte_valid = 1'b0;
      end
    endcase
  end

  // ---- Next state -------------------------------------------------------------

  always @* begin
    state_next     = state_reg;
    addr_next      = addr_reg;
    remain_next    = remain_reg;
    addr_byte_next = addr_byte_reg;
    pending_next   = pending_reg;
    wip_next       = wip_reg;
    abort_next     = abort_reg || (abort && !write_op);
    op_next        = op_reg;
    written_next   = written_reg;
    timeout_next   = timeout_reg;
    done_next      = 1'b0;
    recover_next   = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        abort_next   = 1'b0;
        pending_next = 2'd0;
        if (s_req_valid) begin
          addr_next    = s_req_addr;
          remain_next  = s_req_count;
          op_next      = s_req_op;
          written_next = 1'b0;
          timeout_next = 1'b0;
          state_next   = ST_POLL_CMD;
        end
      end

      ST_POLL_CMD: begin
        if (abort_reg) state_next = ST_FLUSH;
        else if (byte_fire) state_next = ST_POLL_BYTE;
      end

      ST_POLL_BYTE: begin
        if (byte_fire) state_next = ST_POLL_WAIT;
      end

      ST_POLL_WAIT: begin
        if (rx_valid) begin
          wip_next   = rx_data[0];
          state_next = ST_POLL_END;
        end
      end

      ST_POLL_END: begin
        if (m_release_ready) begin
          if (abort_reg) begin
            state_next = ST_FLUSH;
          end else if (!wip_reg && written_reg) begin
            state_next = ST_FLUSH;
          end else if (!wip_reg) begin
            addr_byte_next = 2'd0;
            state_next     = write_op ? ST_WREN : ST_CMD;
          end else if (expired) begin
            timeout_next = 1'b1;
            state_next   = ST_FLUSH;
          end else begin
            state_next = ST_POLL_CMD;
          end
        end
      end

      ST_CMD: begin
        if (abort_reg) state_next = ST_FLUSH;
        else if (byte_fire) state_next = ST_ADDR;
      end

      ST_WREN: begin
        if (byte_fire) state_next = ST_WREN_END;
      end

      ST_WREN_END: begin
        if (m_release_ready) state_next = ST_CMD;
      end

      ST_ADDR: begin
        if (byte_fire) begin
          addr_byte_next = addr_byte_reg + 1'b1;
          if (addr_byte_reg == 2'd2) begin
            case (op_reg)
              OP_ERASE:   state_next = ST_WEND;
              OP_PROGRAM: state_next = ST_WDATA;
              default:    state_next = ST_DATA;
            endcase
          end
        end
      end

      ST_DATA: begin
        if (byte_fire) remain_next = remain_reg - 1'b1;
        if (abort_reg || (remain_reg == 17'd0 && pending_reg == 2'd0)) state_next = ST_END;
      end

      ST_WDATA: begin
        if (byte_fire) remain_next = remain_reg - 1'b1;
        if (remain_reg == 17'd0) state_next = ST_WEND;
      end

      // The part starts its write here, and the poll that follows has its own time-out.
      ST_WEND: begin
        if (m_release_ready) begin
          written_next = 1'b1;
          state_next   = ST_POLL_CMD;
        end
      end

      ST_END: begin
        if (!engine_selected || (m_release_valid && m_release_ready)) state_next = ST_FLUSH;
      end

      ST_FLUSH: begin
        if (!engine_selected && pending_reg == 2'd0 && !fifo_out_valid) state_next = ST_DONE;
      end

      ST_DONE: begin
        done_next  = 1'b1;
        state_next = ST_IDLE;
      end

      default: begin
        recover_next = 1'b1;
        state_next   = ST_IDLE;
      end
    endcase

    if (byte_fire && state_reg == ST_DATA) pending_next = pending_next + 1'b1;
    if (data_rx && pending_reg != 2'd0) pending_next = pending_next - 1'b1;
  end

  // ---- Registers --------------------------------------------------------------

  // The sequencer holds the opcode and address of a flash command for the whole
  // status poll, and one flipped bit could turn a read of image B into an erase or
  // move a write into B's slot, so its control state is triplicated. The copies run on
  // the free-running clock and take new values only in gated ticks.
  localparam CONTROL_W = STATE_W + 24 + 17 + 2 + 1 + 2 + 2 + 1 + 1 + 1 + 1 + 1;
  localparam [CONTROL_W-1:0] CONTROL_RESET = {
    ST_IDLE, 24'd0, 17'd0, OP_READ, 1'b0, 2'd0, 2'd0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0
  };

  brn_tmr_reg #(
      .WIDTH      (CONTROL_W),
      .RESET_VALUE(CONTROL_RESET)
  ) u_control (
      .clk(clk_free),
      .rst_n(rst_n),
      .we(tick_en),
      .wdata({
        state_next,
        addr_next,
        remain_next,
        op_next,
        written_next,
        addr_byte_next,
        pending_next,
        wip_next,
        abort_next,
        timeout_next,
        done_next,
        recover_next
      }),
      .q({
        state_reg,
        addr_reg,
        remain_reg,
        op_reg,
        written_reg,
        addr_byte_reg,
        pending_reg,
        wip_reg,
        abort_reg,
        timeout_reg,
        done_reg,
        recover_reg
      }),
      .mismatch()
  );


  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg <= 16'd0;
      units_reg    <= 16'd0;
      limit_reg    <= 16'd0;
    end else begin

      // The time-out runs from the request, FLASH_TIMEOUT units of 65,536 ticks.
      if (req_fire || (state_reg == ST_WEND && m_release_ready)) begin
        prescale_reg <= 16'd0;
        units_reg    <= 16'd0;
        if (req_fire) limit_reg <= flash_timeout;
      end else begin
        prescale_reg <= prescale_reg + 1'b1;
        if (prescale_reg == 16'hFFFF && !expired) units_reg <= units_reg + 1'b1;
      end
    end
  end

  // ---- Read data FIFO ---------------------------------------------------------

  wire fifo_in_valid = data_rx && !flushing && !abort_reg;

  brn_fifo #(
      .WIDTH  (8),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_data_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_in_valid),
      .s_ready(fifo_in_ready),
      .s_data (rx_data),
      .m_valid(fifo_out_valid),
      .m_ready(m_data_ready || flushing || abort_reg),
      .m_data (m_data),
      .count  (fifo_count)
  );

  // ---- Outputs ----------------------------------------------------------------

  assign s_req_ready = (state_reg == ST_IDLE);
  assign m_data_valid = fifo_out_valid && !flushing && !abort_reg;
  assign done_valid = done_reg;
  assign done_timeout = timeout_reg;
  assign idle = (state_reg == ST_IDLE);
  assign s_tx_ready = (state_reg == ST_WDATA) && m_byte_ready && remain_reg != 17'd0 && s_tx_valid;
  assign writing      = engine_selected && write_op &&
      ((state_reg == ST_CMD) || (state_reg == ST_ADDR) || (state_reg == ST_WDATA) ||
      (state_reg == ST_WEND));
  assign recover = recover_reg;

endmodule
