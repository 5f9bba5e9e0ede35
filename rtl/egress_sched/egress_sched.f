// =============================================================================
// egress_sched.f: egress scheduler files
// =============================================================================

rtl/egress_sched/sl_gate_pkg.sv
rtl/egress_sched/sl_gate_start.sv
rtl/egress_sched/sl_gate_gen.sv
rtl/egress_sched/sl_gate_window.sv
rtl/egress_sched/sl_gate_table.sv
rtl/egress_sched/sl_gate_close.sv
rtl/egress_sched/sl_gate_engine.sv
rtl/egress_sched/sl_egress_sched.sv
