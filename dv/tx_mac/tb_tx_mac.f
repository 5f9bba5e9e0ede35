// =============================================================================
// tb_tx_mac.f: egress MAC testbench files
// =============================================================================

dv/common/tb_timescale.sv
-f rtl/common/common.f
-f rtl/tx_mac/tx_mac.f
dv/tx_mac/tb_tx_mac.sv
