// =============================================================================
// classifier_tb.f: classifier testbench files
// =============================================================================

-f rtl/common/common.f
-f rtl/classifier/classifier.f
dv/classifier/tb_cls_pkg.sv
dv/classifier/tb_classifier.sv
