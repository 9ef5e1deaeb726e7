rtl/tlm/brn_tlm_log.v
rtl/tlm/brn_tlm_prescale.v
rtl/tlm/brn_tlm_raw.v
rtl/tlm/brn_tlm_hk.v
rtl/tlm/brn_tlm_payload.v
rtl/tlm/brn_tlm.v
