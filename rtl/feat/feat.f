// ============================================================================
// feat.f : feature extraction unit sources
// ============================================================================
rtl/feat/brn_feat_thermo_lane.v
rtl/feat/brn_feat_thermo.v
rtl/feat/brn_feat.v
