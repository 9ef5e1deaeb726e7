// ============================================================================
// netlist_public.vlt : public state of flip-flop cells
// ============================================================================

`verilator_config

public_flat_rw -module "sg13g2_df*" -var "IQ"
