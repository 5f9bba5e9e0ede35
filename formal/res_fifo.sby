[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D SL_BUILD_SMALL -I rtl/common rtl/common/sl_pkg.sv rtl/classifier/sl_cls_pkg.sv rtl/classifier/sl_cls_res_fifo.sv tb_fifo_track.sv fv_res_fifo.sv --top fv_res_fifo
prep -top fv_res_fifo

[files]
rtl/common/sl_assert.svh @ROOT@/rtl/common/sl_assert.svh
rtl/common/sl_pkg.sv @ROOT@/rtl/common/sl_pkg.sv
rtl/classifier/sl_cls_pkg.sv @ROOT@/rtl/classifier/sl_cls_pkg.sv
rtl/classifier/sl_cls_res_fifo.sv @ROOT@/rtl/classifier/sl_cls_res_fifo.sv
tb_fifo_track.sv @ROOT@/dv/common/tb_fifo_track.sv
fv_res_fifo.sv @ROOT@/formal/fv_res_fifo.sv
