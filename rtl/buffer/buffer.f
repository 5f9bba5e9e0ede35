// =============================================================================
// buffer.f: files of the buffer manager
// =============================================================================

+incdir+rtl/common
rtl/buffer/sl_buf_pkg.sv
rtl/buffer/sl_buf_banks.sv
rtl/buffer/sl_buf_free_list.sv
rtl/buffer/sl_buf_refcount.sv
rtl/buffer/sl_buf_walker.sv
rtl/buffer/sl_buf_writer.sv
rtl/buffer/sl_buf_reader.sv
rtl/buffer/sl_buffer.sv
