// ============================================================================
// shaper.f : file list of the shaper unit
// ============================================================================
rtl/shaper/brn_shaper_table.v
rtl/shaper/brn_shaper_shadow.v
rtl/shaper/brn_shaper_delay.v
rtl/shaper/brn_shaper_residue.v
rtl/shaper/brn_shaper_filter.v
rtl/shaper/brn_shaper_capture.v
rtl/shaper/brn_shaper_norm.v
rtl/shaper/brn_shaper_lane.v
rtl/shaper/brn_shaper.v
