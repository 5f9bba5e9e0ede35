[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl/common rtl/common/sl_pkg.sv rtl/classifier/sl_cls_pkg.sv rtl/classifier/sl_cls_arb.sv tb_cls_arb_wait.sv fv_cls_arb.sv --top fv_cls_arb
prep -top fv_cls_arb

[files]
rtl/common/sl_assert.svh @ROOT@/rtl/common/sl_assert.svh
rtl/common/sl_pkg.sv @ROOT@/rtl/common/sl_pkg.sv
rtl/classifier/sl_cls_pkg.sv @ROOT@/rtl/classifier/sl_cls_pkg.sv
rtl/classifier/sl_cls_arb.sv @ROOT@/rtl/classifier/sl_cls_arb.sv
tb_cls_arb_wait.sv @ROOT@/dv/classifier/tb_cls_arb_wait.sv
fv_cls_arb.sv @ROOT@/formal/fv_cls_arb.sv
