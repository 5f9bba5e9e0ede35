// =============================================================================
// sl_tsn_switch.f: files of the whole switch
// =============================================================================

+incdir+rtl/common
-f rtl/common/common.f
-f rtl/port/port.f
-f rtl/rx_mac/rx_mac.f
-f rtl/classifier/classifier.f
-f rtl/buffer/buffer.f
-f rtl/seq/seq.f
-f rtl/queue_mgr/queue_mgr.f
-f rtl/egress_sched/egress_sched.f
-f rtl/tx_mac/tx_mac.f
-f rtl/regs/regs.f
-f rtl/time/time.f
-f rtl/watchdog/watchdog.f
-f rtl/estop/estop.f
rtl/top/sl_tsn_switch.sv
