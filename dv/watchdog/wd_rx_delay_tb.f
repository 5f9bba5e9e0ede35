// =============================================================================
// wd_rx_delay_tb.f: files of the port delay measurement
// =============================================================================

dv/common/tb_timescale.sv
-f rtl/common/common.f
-f rtl/rx_mac/rx_mac.f
-f rtl/tx_mac/tx_mac.f
-f rtl/time/time.f
-f rtl/port/port.f
dv/watchdog/tb_wd_rx_delay.sv
