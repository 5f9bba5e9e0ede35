// =============================================================================
// classifier_tb.f: classifier testbench files
// =============================================================================

-f rtl/common/common.f
-f rtl/classifier/classifier.f
dv/common/tb_fifo_track.sv
dv/classifier/tb_res_fifo_bind.sv
dv/classifier/tb_cls_arb_wait.sv
dv/classifier/tb_cls_arb_bind.sv
dv/classifier/tb_cls_pkg.sv
dv/common/tb_verdict_pkg.sv
dv/classifier/tb_classifier.sv
