// =============================================================================
// tb_cdc_snapshot.f: files of the snapshot crossing testbench
// =============================================================================

dv/common/tb_timescale.sv
+incdir+rtl/common
rtl/common/sl_sync.sv
rtl/common/sl_reset_sync.sv
rtl/common/sl_cdc_link.sv
rtl/common/sl_cdc_snapshot.sv
dv/common/tb_verdict_pkg.sv
dv/common/tb_clock_reset.sv
dv/common/tb_cdc_snapshot.sv
