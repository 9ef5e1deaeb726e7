// ============================================================================
// tb_sys.vlt : public access for upset injection and state preload
// ============================================================================
`verilator_config

public_flat_rw -module "brn_tmr_reg" -var "copy_*_reg"
