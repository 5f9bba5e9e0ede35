// =============================================================================
// time.f: files of the time replicas
// =============================================================================

rtl/time/sl_time_core.sv
rtl/time/sl_time_replica.sv
