// =============================================================================
// tx_mac.f: egress MAC files
// =============================================================================

rtl/tx_mac/sl_tx_pkg.sv
rtl/tx_mac/sl_tx_stop_buf.sv
rtl/tx_mac/sl_tx_src.sv
rtl/tx_mac/sl_tx_frame.sv
rtl/tx_mac/sl_tx_mac.sv
