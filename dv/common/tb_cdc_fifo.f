// =============================================================================
// tb_cdc_fifo.f: files of the asynchronous FIFO testbench
// =============================================================================

dv/common/tb_timescale.sv
+incdir+rtl/common
rtl/common/sl_sync.sv
rtl/common/sl_reset_sync.sv
rtl/common/sl_cdc_link.sv
rtl/common/sl_cdc_fifo.sv
dv/common/tb_fifo_track.sv
dv/common/tb_cdc_fifo_bind.sv
dv/common/tb_verdict_pkg.sv
dv/common/tb_clock_reset.sv
dv/common/tb_cdc_fifo.sv
