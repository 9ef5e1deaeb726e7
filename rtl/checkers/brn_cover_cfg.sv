// ============================================================================
// brn_cover_cfg.sv : cover points of boot outcomes and engine meetings
// ============================================================================

module brn_cover_cfg (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_busy,
    input logic       reboot_req,
    input logic       reload_req_valid,
    input logic       reload_req_ready,
    input logic       reload_done_valid,
    input logic       reload_done_ok,
    input logic       upl_cmd_valid,
    input logic [7:0] upl_cmd_op,
    input logic       upl_cmd_accept,
    input logic       upload_busy,
    input logic       pb_req_valid,
    input logic       pb_req_ready,
    input logic       s_scrub_valid,
    input logic       s_scrub_ready,
    input logic       m_log_valid,
    input logic       m_log_ready,
    input logic [7:0] m_log_code,
    input logic [1:0] m_log_source
);

  localparam logic [7:0] EV_BOOT_GOOD = 8'h10;
  localparam logic [7:0] EV_IMAGE_BAD = 8'h11;
  localparam logic [7:0] EV_SAFE_MODE = 8'h12;
  localparam logic [7:0] EV_FLASH_TIMEOUT = 8'h13;
  localparam logic [7:0] EV_SWAP_CANCELLED = 8'h15;
  localparam logic [7:0] EV_UPLOAD_DONE = 8'h16;
  localparam logic [1:0] SOURCE_A = 2'd1;
  localparam logic [1:0] SOURCE_B = 2'd2;
  localparam logic [7:0] OP_STAGE = 8'h22;

  wire        logged = m_log_valid && m_log_ready;
  wire  [7:0] code = m_log_code;
  wire  [1:0] source = m_log_source;
  wire        command_taken = upl_cmd_valid && upl_cmd_accept;

  logic       reset_before;
  logic       busy_before;

  always_ff @(posedge clk) begin
    reset_before <= !rst_n;
    busy_before  <= upload_busy;
  end

  // ---- Boot outcomes ----------------------------------------------------------

  c_boot_good_a :
  cover property (@(posedge clk) rst_n && logged && code == EV_BOOT_GOOD && source == SOURCE_A);
  c_boot_good_b :
  cover property (@(posedge clk) rst_n && logged && code == EV_BOOT_GOOD && source == SOURCE_B);
  c_boot_image_a_bad :
  cover property (@(posedge clk) rst_n && logged && code == EV_IMAGE_BAD && source == SOURCE_A);
  c_boot_image_b_bad :
  cover property (@(posedge clk) rst_n && logged && code == EV_IMAGE_BAD && source == SOURCE_B);
  c_boot_safe_mode :
  cover property (@(posedge clk) rst_n && logged && code == EV_SAFE_MODE);
  c_boot_flash_timeout :
  cover property (@(posedge clk) rst_n && logged && code == EV_FLASH_TIMEOUT);

  // ---- Meeting requests in the engine -----------------------------------------

  c_reboot_queued_while_busy :
  cover property (@(posedge clk) rst_n && reboot_req && cfg_busy);
  c_reload_held :
  cover property (@(posedge clk) rst_n && reload_req_valid && !reload_req_ready);
  c_reload_meets_command :
  cover property (@(posedge clk) rst_n && reload_req_valid && reload_req_ready && command_taken);
  c_stage_meets_reboot :
  cover property (@(posedge clk) rst_n && command_taken && upl_cmd_op == OP_STAGE && reboot_req);
  c_scrub_meets_page_access :
  cover property (@(posedge clk) rst_n && s_scrub_valid && !s_scrub_ready && pb_req_valid && pb_req_ready);
  c_page_access_first_tick :
  cover property (@(posedge clk) rst_n && reset_before && pb_req_valid);
  c_reset_during_upload :
  cover property (@(posedge clk) !rst_n && busy_before);
  c_swap_cancelled :
  cover property (@(posedge clk) rst_n && logged && code == EV_SWAP_CANCELLED);
  c_upload_done :
  cover property (@(posedge clk) rst_n && logged && code == EV_UPLOAD_DONE);

  // ---- Region reloads ---------------------------------------------------------

  c_reload_good :
  cover property (@(posedge clk) rst_n && reload_done_valid && reload_done_ok);
  c_reload_failed :
  cover property (@(posedge clk) rst_n && reload_done_valid && !reload_done_ok);

endmodule
