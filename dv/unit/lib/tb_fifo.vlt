// ============================================================================
// tb_fifo.vlt : public access for pointer, count and flag upsets
// ============================================================================
`verilator_config

// Keep rst_n out of this list. With rst_n public the simulator does not disable the
// checker attempts that span a one-cycle reset, so cases that start with reset(1)
// fail on the FIFO checker although the RTL is correct.

public_flat_rw -module "brn_fifo" -var "wr_ptr_reg"
public_flat_rw -module "brn_fifo" -var "rd_ptr_reg"
public_flat_rw -module "brn_fifo" -var "count_reg"
public_flat_rw -module "brn_fifo" -var "not_full_reg"
public_flat_rw -module "brn_tmr_reg" -var "copy_a_reg"
public_flat_rw -module "brn_tmr_reg" -var "copy_b_reg"
public_flat_rw -module "brn_tmr_reg" -var "copy_c_reg"
