// =============================================================================
// tb_tx_mac.f: egress MAC testbench files
// =============================================================================

+incdir+dv/tx_mac
dv/common/tb_timescale.sv
-f rtl/common/common.f
-f rtl/tx_mac/tx_mac.f
dv/common/tb_verdict_pkg.sv
dv/tx_mac/tb_tx_mac.sv
