// ============================================================================
// tb_fifo.vlt : public access to the read pointer for the upset case
// ============================================================================
`verilator_config

public_flat_rw -module "brn_fifo" -var "rd_ptr_reg"
