// =============================================================================
// watchdog_tb.f: watchdog testbench files
// =============================================================================

-f rtl/common/common.f
-f rtl/watchdog/watchdog.f
+incdir+dv/watchdog
dv/watchdog/tb_wd_pkg.sv
dv/watchdog/tb_watchdog.sv
