// =============================================================================
// time.f: files of the time replicas
// =============================================================================

rtl/time/sl_time_pkg.sv
rtl/time/sl_time_add_staged.sv
rtl/time/sl_time_rate.sv
rtl/time/sl_time_core.sv
rtl/time/sl_time_loop.sv
rtl/time/sl_time_replica.sv
