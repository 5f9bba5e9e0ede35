// =============================================================================
// egress_sched.f: egress scheduler files
// =============================================================================

rtl/egress_sched/sl_egress_sched.sv
