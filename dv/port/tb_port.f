// =============================================================================
// tb_port.f: port wrapper testbench files
// =============================================================================

dv/common/tb_timescale.sv
-f rtl/common/common.f
-f rtl/time/time.f
-f rtl/rx_mac/rx_mac.f
-f rtl/tx_mac/tx_mac.f
-f rtl/port/port.f
dv/common/tb_verdict_pkg.sv
dv/port/tb_port.sv
