// =============================================================================
// sl_tb_netlist.f: switch testbench on the synthesized netlist
// =============================================================================

--timescale 1ns/1ps
+define+SL_GATE_NETLIST
rtl/common/sl_pkg.sv
-f syn/models/models.f
-f dv/tb/sl_tb_files.f
