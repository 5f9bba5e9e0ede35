// =============================================================================
// port.f: files of the per-port wrapper
// =============================================================================

rtl/port/sl_port_count_sync.sv
rtl/port/sl_port_event_sync.sv
rtl/port/sl_port_tx_count.sv
rtl/port/sl_port_rx_count.sv
rtl/port/sl_port.sv
