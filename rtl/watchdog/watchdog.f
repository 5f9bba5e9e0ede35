// =============================================================================
// watchdog.f: files of the arrival watchdog
// =============================================================================

rtl/watchdog/sl_watchdog.sv
