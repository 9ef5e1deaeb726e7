// ============================================================================
// cfg.f : configuration engine sources
// ============================================================================
rtl/cfg/brn_cfg_spi.v
rtl/cfg/brn_cfg_seq.v
rtl/cfg/brn_cfg_safe.v
rtl/cfg/brn_cfg_parse.v
rtl/cfg/brn_cfg_banks.v
rtl/cfg/brn_cfg_load.v
rtl/cfg/brn_cfg_jobs.v
rtl/cfg/brn_cfg_reload.v
rtl/cfg/brn_cfg_upload.v
rtl/cfg/brn_cfg.v
