// =============================================================================
// rx_mac_tb.f: ingress MAC testbench files
// =============================================================================

-f rtl/common/common.f
-f rtl/rx_mac/rx_mac.f
dv/rx_mac/tb_rx_mac_pkg.sv
dv/common/tb_verdict_pkg.sv
dv/rx_mac/tb_rx_mac.sv
