// ============================================================================
// public.vlt : signals the top-level testbenches reach by name
// ============================================================================

`verilator_config

// Only these signals are public, because public access to every signal made the
// model three times slower. Logic that reads a writable signal is evaluated again
// on every call of the model, so only the signals the testbenches write are
// public_flat_rw. A testbench that looks up a listed name left out here, or writes
// a signal that is only readable, fails.

// ---- Read --------------------------------------------------------------------

public_flat_rd -module "*" -var "*_reg"
public_flat_rd -module "brn_clock_gate" -var "enable"
public_flat_rd -module "brn_clock_gate" -var "force_on"
public_flat_rd -module "brn_clock_gate" -var "gclk"
public_flat_rd -module "brn_ram_1p" -var "cs"
public_flat_rd -module "brn_ram_1p" -var "we"
public_flat_rd -module "brn_ram_1p" -var "addr"
public_flat_rd -module "brn_ram_1p" -var "wdata"
public_flat_rd -module "brn_ram_2p" -var "a_rd_en"
public_flat_rd -module "brn_ram_2p" -var "b_cs"
public_flat_rd -module "brn_ram_2p" -var "b_we"
public_flat_rd -module "brn_ram_2p" -var "b_addr"
public_flat_rd -module "brn_ram_2p" -var "b_wdata"
public_flat_rd -module "brn_coinc_slot" -var "is_free"

// Unit ports
public_flat_rd -module "brn_scrub" -var "init_done"
public_flat_rd -module "brn_scrub" -var "scrub_pass_pulse"
public_flat_rd -module "brn_scrub" -var "scrub_req_*"
public_flat_rd -module "brn_scrub" -var "scrub_rsp_valid"
public_flat_rd -module "brn_cfg" -var "clk"
public_flat_rd -module "brn_cfg" -var "pb_req_*"
public_flat_rd -module "brn_cfg" -var "reload_req_*"
public_flat_rd -module "brn_cfg" -var "reload_done_*"
public_flat_rd -module "brn_sys" -var "log_drop_pulse"

// Classifier links of the anomaly timing case
public_flat_rd -module "brn_bnn" -var "s_feat_valid"
public_flat_rd -module "brn_bnn" -var "s_feat_ready"
public_flat_rd -module "brn_bnn" -var "m_cls_valid"
public_flat_rd -module "brn_bnn" -var "m_cls_ready"
// Top-level nets
public_flat_rd -module "brn_top" -var "anom_*"
public_flat_rd -module "brn_top" -var "upl_cmd_valid"
public_flat_rd -module "brn_top" -var "swap_set_valid"
public_flat_rd -module "brn_top" -var "second_tick"
public_flat_rd -module "brn_top" -var "reboot_req"
public_flat_rd -module "brn_top" -var "gate_request"

// ---- Read and write ------------------------------------------------------------

// Memories and triplicated copies
public_flat_rw -module "brn_ram_1p" -var "mem"
public_flat_rw -module "brn_ram_2p" -var "mem"
public_flat_rw -module "brn_tmr_reg" -var "copy_*_reg"

// Control states and pipeline registers
public_flat_rw -module "brn_anom_results" -var "valid_reg"
public_flat_rw -module "brn_anom_seq" -var "pass_reg"
public_flat_rw -module "brn_bnn_seq" -var "fetch_state_reg"
public_flat_rw -module "brn_bnn_seq" -var "finish_event_reg"
public_flat_rw -module "brn_bnn_seq" -var "finish_valid_reg"
public_flat_rw -module "brn_bnn_seq" -var "seq_state_reg"
public_flat_rw -module "brn_coinc_alloc" -var "older_reg"
public_flat_rw -module "brn_coinc_slot" -var "state_reg"
public_flat_rw -module "brn_ecc_ram_1p" -var "scrub_stage2_reg"
public_flat_rw -module "brn_feat_thermo" -var "reading_reg"
public_flat_rw -module "brn_feat_thermo" -var "step_reg"
public_flat_rw -module "brn_fifo" -var "count_reg"
public_flat_rw -module "brn_fifo" -var "rd_ptr_reg"
public_flat_rw -module "brn_hist_close" -var "state_reg"
public_flat_rw -module "brn_ingress" -var "slot_reg"
public_flat_rw -module "brn_shaper_capture" -var "count_reg"
public_flat_rw -module "brn_shaper_capture" -var "gap_reg"
public_flat_rw -module "brn_shaper_filter" -var "*_reg"
public_flat_rw -module "brn_shaper_lane" -var "lane_rise_reg"
public_flat_rw -module "brn_shaper_shadow" -var "run_shadow_reg"
public_flat_rw -module "brn_shaper_shadow" -var "s8_shadow_reg"
public_flat_rw -module "brn_tlm" -var "index_reg"
public_flat_rw -module "brn_tlm" -var "kind_reg"
public_flat_rw -module "brn_tlm" -var "state_reg"
public_flat_rw -module "brn_tlm_hk" -var "snapshot_reg"

// Clock-gate latches flipped in mid-phase
public_flat_rw -module "brn_clock_gate" -var "enable_latch"

// Log requests forced by the telemetry cases
public_flat_rw -module "brn_bnn_log" -var "log_valid_reg"
public_flat_rw -module "brn_bnn_log" -var "log_data_reg"
public_flat_rw -module "brn_hist" -var "log_valid_reg"
public_flat_rw -module "brn_hist" -var "log_data_reg"
