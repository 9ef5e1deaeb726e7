// ============================================================================
// ingress.f : file list of the ingress unit
// ============================================================================
rtl/ingress/brn_ingress_table.v
rtl/ingress/brn_ingress_lane.v
rtl/ingress/brn_ingress.v
