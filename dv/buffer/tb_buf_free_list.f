// =============================================================================
// tb_buf_free_list.f: free list testbench files
// =============================================================================

+incdir+rtl/common
rtl/common/sl_pkg.sv
rtl/common/sl_ram_1r1w.sv
rtl/buffer/sl_buf_pkg.sv
rtl/buffer/sl_buf_free_list.sv
dv/common/tb_verdict_pkg.sv
dv/buffer/tb_free_list_own.sv
dv/buffer/tb_free_list_bind.sv
dv/buffer/tb_buf_free_list.sv
