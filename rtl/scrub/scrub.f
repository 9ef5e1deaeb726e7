// ============================================================================
// scrub.f : scrub unit
// ============================================================================
rtl/scrub/brn_scrub_seq.v
rtl/scrub/brn_scrub_count.v
rtl/scrub/brn_scrub.v
