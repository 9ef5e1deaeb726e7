// ============================================================================
// public.vlt : signals the top-level testbenches reach by name
// ============================================================================

`verilator_config

// Only these signals are public, because public access to every signal made the
// model three times slower. A testbench that looks up a listed name left out here
// fails on the missing signal.

// ---- Registers and memories ---------------------------------------------------

public_flat_rw -module "*" -var "*_reg"
public_flat_rw -module "brn_ram_1p" -var "mem"
public_flat_rw -module "brn_ram_2p" -var "mem"

// ---- Enables and selects --------------------------------------------------------

public_flat_rw -module "brn_clock_gate" -var "enable"
public_flat_rw -module "brn_clock_gate" -var "force_on"
public_flat_rw -module "brn_ram_1p" -var "cs"
public_flat_rw -module "brn_ram_1p" -var "we"
public_flat_rw -module "brn_ram_1p" -var "addr"
public_flat_rw -module "brn_ram_1p" -var "wdata"
public_flat_rw -module "brn_ram_2p" -var "a_rd_en"
public_flat_rw -module "brn_ram_2p" -var "b_cs"
public_flat_rw -module "brn_ram_2p" -var "b_we"
public_flat_rw -module "brn_ram_2p" -var "b_addr"
public_flat_rw -module "brn_ram_2p" -var "b_wdata"
public_flat_rw -module "brn_coinc_slot" -var "is_free"

// ---- Unit ports -----------------------------------------------------------------

public_flat_rw -module "brn_scrub" -var "init_done"
public_flat_rw -module "brn_scrub" -var "scrub_pass_pulse"
public_flat_rw -module "brn_scrub" -var "scrub_req_*"
public_flat_rw -module "brn_scrub" -var "scrub_rsp_valid"
public_flat_rw -module "brn_cfg" -var "pb_req_*"
public_flat_rw -module "brn_cfg" -var "reload_req_*"
public_flat_rw -module "brn_cfg" -var "reload_done_*"
public_flat_rw -module "brn_sys" -var "log_drop_pulse"

// ---- Top-level nets -------------------------------------------------------------

public_flat_rw -module "brn_top" -var "upl_cmd_valid"
public_flat_rw -module "brn_top" -var "swap_set_valid"
public_flat_rw -module "brn_top" -var "second_tick"
public_flat_rw -module "brn_top" -var "reboot_req"
