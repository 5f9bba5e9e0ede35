// =============================================================================
// tb_time.f: files of the time replica testbench
// =============================================================================

dv/time/tb_time_timescale.sv
+incdir+rtl/common
rtl/common/sl_pkg.sv
rtl/common/sl_crc_pkg.sv
rtl/common/sl_sync.sv
rtl/common/sl_reset_sync.sv
rtl/common/sl_prefix_add.sv
-f rtl/time/time.f
rtl/rx_mac/sl_rx_pkg.sv
rtl/rx_mac/sl_rx_decode.sv
dv/time/tb_time.sv
