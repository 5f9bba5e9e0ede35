// =============================================================================
// watchdog.f: files of the arrival watchdog
// =============================================================================

rtl/watchdog/sl_wd_pkg.sv
rtl/watchdog/sl_wd_fifo.sv
rtl/watchdog/sl_wd_time.sv
rtl/watchdog/sl_wd_lane.sv
rtl/watchdog/sl_wd_streams.sv
rtl/watchdog/sl_wd_due.sv
rtl/watchdog/sl_wd_wheel.sv
rtl/watchdog/sl_wd_service.sv
rtl/watchdog/sl_wd_arm.sv
rtl/watchdog/sl_wd_kept.sv
rtl/watchdog/sl_wd_counters.sv
rtl/watchdog/sl_wd_events.sv
rtl/watchdog/sl_wd_regs.sv
rtl/watchdog/sl_watchdog.sv
