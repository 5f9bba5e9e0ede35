[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
bmc: depth 14
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D SL_BUILD_SMALL -I rtl/common sl_pkg.sv rtl/buffer/sl_buf_pkg.sv rtl/common/sl_ram_1r1w.sv rtl/buffer/sl_buf_free_list.sv tb_free_list_own.sv fv_free_list.sv --top fv_free_list
prep -top fv_free_list
memory_map
opt -fast

[files]
rtl/common/sl_assert.svh @ROOT@/rtl/common/sl_assert.svh
sl_pkg.sv @SRC@/sl_pkg.sv
rtl/buffer/sl_buf_pkg.sv @ROOT@/rtl/buffer/sl_buf_pkg.sv
rtl/common/sl_ram_1r1w.sv @ROOT@/rtl/common/sl_ram_1r1w.sv
rtl/buffer/sl_buf_free_list.sv @ROOT@/rtl/buffer/sl_buf_free_list.sv
tb_free_list_own.sv @ROOT@/dv/buffer/tb_free_list_own.sv
fv_free_list.sv @ROOT@/formal/fv_free_list.sv
