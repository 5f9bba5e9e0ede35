// =============================================================================
// classifier.f: files of the classifier
// =============================================================================

rtl/classifier/sl_cls_pkg.sv
rtl/classifier/sl_cls_res_fifo.sv
rtl/classifier/sl_cls_arb.sv
rtl/classifier/sl_cls_lookup.sv
rtl/classifier/sl_cls_install.sv
rtl/classifier/sl_cls_regs.sv
rtl/classifier/sl_classifier.sv
