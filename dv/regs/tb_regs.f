// =============================================================================
// tb_regs.f: files of the register unit testbench
// =============================================================================

+incdir+rtl/common
rtl/common/sl_pkg.sv
-f rtl/regs/regs.f
dv/common/tb_verdict_pkg.sv
dv/regs/tb_regs.sv
