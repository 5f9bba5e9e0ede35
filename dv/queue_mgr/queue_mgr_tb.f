+incdir+rtl/common
rtl/common/sl_pkg.sv
rtl/common/sl_ram_1r1w.sv
-f rtl/seq/seq.f
-f rtl/queue_mgr/queue_mgr.f
dv/seq/seq_ref_pkg.sv
dv/queue_mgr/qm_tb_pkg.sv
dv/common/tb_verdict_pkg.sv
dv/queue_mgr/tb_queue_mgr.sv
