// =============================================================================
// port.f: files of the per-port wrapper
// =============================================================================

rtl/port/sl_port.sv
