// =============================================================================
// tb_egress_sched.f: egress scheduler testbench files
// =============================================================================

dv/common/tb_timescale.sv
-f rtl/common/common.f
-f rtl/egress_sched/egress_sched.f
dv/egress_sched/tb_egress_sched.sv
