// ============================================================================
// brn_sys_command.v : command decode, upload and page buffer forwarding
// ============================================================================

`include "brn_defs.vh"

/* verilator lint_off PINCONNECTEMPTY */  // TMR mismatch flags stay open, the voters self-correct
module brn_sys_command #(
    parameter INDEX_W = 10
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // Access from the bus slave
    input  wire                    wr_ok,
    input  wire                    wr_word,
    input  wire                    program_running,
    input  wire [     INDEX_W-1:0] wr_index,
    input  wire [            31:0] wr_data,
    input  wire                    rd_valid,
    input  wire [     INDEX_W-1:0] rd_index,
    output wire                    wr_hold,
    output wire                    rd_hold,
    output wire                    wr_timeout,
    output wire                    rd_timeout,
    output reg                     cmd_accepted,
    // Status
    input  wire                    cfg_busy,
    input  wire [            31:0] rail_status,
    input  wire                    wdog_expire,
    // Pulses
    output wire                    wdog_kick,
    output wire                    act_clear,
    output wire                    reboot_req,
    output wire                    cmd_clear_valid,
    output wire                    cmd_notice_valid,
    output wire [ `BRN_RAIL_W-1:0] cmd_rail,
    output wire [`BRN_SENSE_W-1:0] cmd_value,
    // Upload commands and page buffer
    output wire                    upl_cmd_valid,
    output wire [             7:0] upl_cmd_op,
    output wire [            15:0] upl_cmd_value,
    input  wire                    upl_cmd_accept,
    output wire                    pb_req_valid,
    input  wire                    pb_req_ready,
    output wire                    pb_req_we,
    output wire [             5:0] pb_req_addr,
    output wire [            31:0] pb_req_wdata,
    input  wire                    pb_rsp_valid
);

  // ---- Register words --------------------------------------------------------

  localparam ADDR_W = INDEX_W + 2;

  localparam [ADDR_W-1:0] ADDR_COMMAND = 12'h018;
  localparam [ADDR_W-1:0] ADDR_WDOG_KICK = 12'h050;
  localparam [ADDR_W-1:0] ADDR_ACT_CLEAR = 12'h098;
  localparam [ADDR_W-1:0] ADDR_PAGE_FIRST = 12'h400;
  localparam [ADDR_W-1:0] ADDR_PAGE_LAST = 12'h4FC;

  localparam [7:0] OP_REBOOT = 8'h01;
  localparam [7:0] OP_RAIL_CLEAR = 8'h10;
  localparam [7:0] OP_RAIL_NOTICE = 8'h11;
  localparam [7:0] OP_UPLOAD_FIRST = 8'h20;
  localparam [7:0] OP_UPLOAD_LAST = 8'h23;
  localparam [2:0] RAIL_STATE_DEAD = 3'd5;

  localparam NUM_RAILS = `BRN_NUM_RAILS;

  wire command_ok = wr_ok && wr_index == ADDR_COMMAND[ADDR_W-1:2];

  assign wdog_kick = wr_ok && wr_index == ADDR_WDOG_KICK[ADDR_W-1:2];
  assign act_clear = wr_ok && wr_index == ADDR_ACT_CLEAR[ADDR_W-1:2];

  // ---- Command decode -----------------------------------------------------------

  wire [7:0] cmd_opcode = wr_data[7:0];
  wire [7:0] cmd_argument = wr_data[15:8];
  wire       cmd_arg_ok = cmd_argument < NUM_RAILS;
  wire [2:0] cmd_rail_state = rail_status[{1'b0, cmd_argument[1:0], 2'b00}+:3];
  wire       cmd_upload = cmd_opcode >= OP_UPLOAD_FIRST && cmd_opcode <= OP_UPLOAD_LAST;

  wire       upload_accepted;

  always @* begin
    cmd_accepted = 1'b0;
    case (cmd_opcode)
      OP_REBOOT:      cmd_accepted = !cfg_busy;
      OP_RAIL_CLEAR:  cmd_accepted = cmd_arg_ok && cmd_rail_state == RAIL_STATE_DEAD;
      OP_RAIL_NOTICE: cmd_accepted = cmd_arg_ok;
      default:        cmd_accepted = cmd_upload && upload_accepted;
    endcase
  end

  // ---- Command pulses -----------------------------------------------------------

  // Command pulses leave one tick after the write. They are triplicated so that
  // an upset cannot issue a command.
  localparam PULSE_W = 3 + `BRN_RAIL_W + `BRN_SENSE_W;

  wire reboot_now = (command_ok && cmd_opcode == OP_REBOOT) || (wdog_expire && !cfg_busy);
  wire clear_now = command_ok && cmd_opcode == OP_RAIL_CLEAR;
  wire notice_now = command_ok && cmd_opcode == OP_RAIL_NOTICE;
  wire [`BRN_RAIL_W-1:0] cmd_rail_q;
  wire [`BRN_SENSE_W-1:0] cmd_value_q;

  brn_tmr_reg #(
      .WIDTH      (PULSE_W),
      .RESET_VALUE(0)
  ) u_pulses (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .wdata({
        reboot_now,
        clear_now,
        notice_now,
        command_ok ? cmd_argument[`BRN_RAIL_W-1:0] : cmd_rail_q,
        command_ok ? wr_data[16+:`BRN_SENSE_W] : cmd_value_q
      }),
      .q({reboot_req, cmd_clear_valid, cmd_notice_valid, cmd_rail_q, cmd_value_q}),
      .mismatch()
  );

  assign cmd_rail  = cmd_rail_q;
  assign cmd_value = cmd_value_q;

  // ---- Upload commands ----------------------------------------------------------

  // The command leaves a register in the tick after the write reaches execution,
  // and the engine's answer is registered in the tick after that, so that no path
  // runs from the engine's accept to a port. The write waits for the answer. The
  // three flags are triplicated, because a flip could issue a command.
  wire upload_write = wr_word && wr_index == ADDR_COMMAND[ADDR_W-1:2] && cmd_upload;
  wire upload_sent;
  wire upload_answered;
  wire upload_sent_next = upload_write && !upload_sent && !upload_answered;
  wire upload_waits = upload_write && !upload_answered;

  brn_tmr_reg #(
      .WIDTH      (3),
      .RESET_VALUE(3'b000)
  ) u_upload (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({upload_sent_next, upload_sent, upload_sent && upl_cmd_accept}),
      .q       ({upload_sent, upload_answered, upload_accepted}),
      .mismatch()
  );

  assign upl_cmd_valid = upload_sent;
  assign upl_cmd_op    = cmd_opcode;
  assign upl_cmd_value = wr_data[31:16];

  // ---- Page buffer --------------------------------------------------------------

  // Page buffer accesses stay in their execution tick until the engine answers.
  // A write goes first when both channels wait, and a read is issued once.
  wire [ADDR_W-1:0] wr_addr = {wr_index, 2'b00};
  wire [ADDR_W-1:0] rd_addr = {rd_index, 2'b00};
  wire wr_page = wr_addr >= ADDR_PAGE_FIRST && wr_addr <= ADDR_PAGE_LAST;
  wire rd_page = rd_addr >= ADDR_PAGE_FIRST && rd_addr <= ADDR_PAGE_LAST;
  // Equal to wr_ok for a page word, without the command checks, which read inputs
  wire page_write = wr_word && wr_page && !program_running;
  wire page_read = rd_valid && rd_page;
  wire read_issued;
  reg read_issued_next;

  wire page_read_request = page_read && !read_issued && !page_write;
  wire page_read_taken = page_read_request && pb_req_ready;
  wire page_read_done = page_read && pb_rsp_valid && (read_issued || page_read_taken);

  always @* begin
    if (page_read_done || !page_read) read_issued_next = 1'b0;
    else if (page_read_taken) read_issued_next = 1'b1;
    else read_issued_next = read_issued;
  end

  // A flip of this flag before the request is taken would hold the read for ever
  brn_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_read_issued (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (read_issued_next),
      .q       (read_issued),
      .mismatch()
  );

  // ---- Page buffer time-out -------------------------------------------------------

  // The engine answers within a few ticks, so an access still waiting in the last
  // tick of the limit has lost its handshake and ends with SLVERR.
  localparam WAIT_W = 8;
  localparam [WAIT_W-1:0] WAIT_LIMIT = {WAIT_W{1'b1}};

  wire write_waits = page_write && !pb_req_ready;
  wire read_waits = page_read && !page_read_done;
  wire [WAIT_W-1:0] write_wait;
  wire [WAIT_W-1:0] read_wait;
  wire [WAIT_W-1:0] write_wait_next = !write_waits ? {WAIT_W{1'b0}} :
      (write_wait == WAIT_LIMIT) ? WAIT_LIMIT : write_wait + 1'b1;
  wire [WAIT_W-1:0] read_wait_next = !read_waits ? {WAIT_W{1'b0}} :
      (read_wait == WAIT_LIMIT) ? WAIT_LIMIT : read_wait + 1'b1;

  brn_tmr_reg #(
      .WIDTH      (2 * WAIT_W),
      .RESET_VALUE({2 * WAIT_W{1'b0}})
  ) u_page_wait (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({read_wait_next, write_wait_next}),
      .q       ({read_wait, write_wait}),
      .mismatch()
  );

  assign wr_timeout   = write_waits && write_wait == WAIT_LIMIT;
  assign rd_timeout   = read_waits && read_wait == WAIT_LIMIT;

  assign pb_req_valid = page_write || page_read_request;
  assign pb_req_we    = page_write;
  assign pb_req_addr  = page_write ? wr_index[5:0] : rd_index[5:0];
  assign pb_req_wdata = wr_data;

  assign wr_hold      = (write_waits && !wr_timeout) || upload_waits;
  assign rd_hold      = read_waits && !rd_timeout;

endmodule
