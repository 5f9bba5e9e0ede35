rtl/queue_mgr/sl_qm_results.sv
rtl/queue_mgr/sl_qm_enqueue.sv
rtl/queue_mgr/sl_qm_rings.sv
rtl/queue_mgr/sl_qm_free.sv
rtl/queue_mgr/sl_qm_counters.sv
rtl/queue_mgr/sl_queue_mgr.sv
