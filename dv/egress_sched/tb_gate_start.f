// =============================================================================
// tb_gate_start.f: first cycle start testbench files
// =============================================================================

dv/common/tb_timescale.sv
-f rtl/common/common.f
-f rtl/egress_sched/egress_sched.f
dv/common/tb_verdict_pkg.sv
dv/egress_sched/tb_gate_start.sv
