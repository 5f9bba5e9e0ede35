// =============================================================================
// tb_estop.f: emergency-stop path testbench files
// =============================================================================

dv/common/tb_timescale.sv
-f rtl/common/common.f
-f rtl/estop/estop.f
+incdir+dv/estop
dv/estop/tb_estop.sv
