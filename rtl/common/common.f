// =============================================================================
// common.f: files of the shared primitives
// =============================================================================

+incdir+rtl/common
rtl/common/sl_pkg.sv
rtl/common/sl_crc_pkg.sv
rtl/common/sl_sync.sv
rtl/common/sl_gray_sync.sv
rtl/common/sl_reset_sync.sv
rtl/common/sl_cfg_req.sv
rtl/common/sl_ram_1rw.sv
rtl/common/sl_ram_1r1w.sv
rtl/common/sl_ram_shape_pkg.sv
rtl/common/sl_ram_macro_1rw.sv
rtl/common/sl_ram_macro_1r1w.sv
rtl/common/sl_cdc_link.sv
rtl/common/sl_cdc_fifo.sv
rtl/common/sl_cdc_snapshot.sv
rtl/common/sl_prefix_add.sv
