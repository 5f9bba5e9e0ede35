// =============================================================================
// tb_regs_top.f: files of the register map testbench
// =============================================================================

--timescale 1ns/1ps
-f rtl/sl_tsn_switch.f
+incdir+dv/regs_top
dv/tb/sl_tb_if.sv
dv/regs_top/tb_regs_top_pkg.sv
dv/common/tb_verdict_pkg.sv
dv/regs_top/tb_regs_top.sv
