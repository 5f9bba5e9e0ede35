// =============================================================================
// rx_mac.f: files of the ingress MAC
// =============================================================================

rtl/rx_mac/sl_rx_pkg.sv
rtl/rx_mac/sl_rx_decode.sv
rtl/rx_mac/sl_rx_crc.sv
rtl/rx_mac/sl_rx_stop.sv
rtl/rx_mac/sl_rx_frag.sv
rtl/rx_mac/sl_rx_hdr.sv
rtl/rx_mac/sl_rx_untag.sv
rtl/rx_mac/sl_rx_fcs.sv
rtl/rx_mac/sl_rx_join.sv
rtl/rx_mac/sl_rx_pack.sv
rtl/rx_mac/sl_rx_mac.sv
