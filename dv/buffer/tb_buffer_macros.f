// =============================================================================
// tb_buffer_macros.f: buffer manager testbench on RAM macro models
// =============================================================================

+define+SL_RAM_MACROS
+incdir+rtl/common
-f syn/models/models.f
rtl/common/sl_pkg.sv
rtl/common/sl_ram_1rw.sv
rtl/common/sl_ram_1r1w.sv
rtl/common/sl_ram_shape_pkg.sv
rtl/common/sl_ram_macro_1rw.sv
rtl/common/sl_ram_macro_1r1w.sv
-f rtl/buffer/buffer.f
dv/common/tb_verdict_pkg.sv
dv/buffer/tb_buffer.sv
