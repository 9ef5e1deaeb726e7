rtl/tlm/brn_tlm_log.v
rtl/tlm/brn_tlm_prescale.v
rtl/tlm/brn_tlm.v
