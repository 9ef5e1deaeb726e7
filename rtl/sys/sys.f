// ============================================================================
// sys.f : file list of the system unit
// ============================================================================
rtl/sys/brn_sys_axil.v
rtl/sys/brn_sys_rail_regs.v
rtl/sys/brn_sys_status.v
rtl/sys/brn_sys_ctrl_regs.v
rtl/sys/brn_sys_command.v
rtl/sys/brn_sys_read.v
rtl/sys/brn_sys_regs.v
rtl/sys/brn_sys_time.v
rtl/sys/brn_sys_period.v
rtl/sys/brn_sys_log.v
rtl/sys/brn_sys_power.v
rtl/sys/brn_sys.v
