// =============================================================================
// tb_buffer.f: buffer manager testbench files
// =============================================================================

+incdir+rtl/common
rtl/common/sl_pkg.sv
rtl/common/sl_ram_1rw.sv
rtl/common/sl_ram_1r1w.sv
-f rtl/buffer/buffer.f
dv/common/tb_verdict_pkg.sv
dv/buffer/tb_buffer.sv
