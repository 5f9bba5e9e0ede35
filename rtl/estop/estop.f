// =============================================================================
// estop.f: files of the emergency-stop path
// =============================================================================

rtl/estop/sl_estop_pkg.sv
rtl/estop/sl_estop_writer.sv
rtl/estop/sl_estop_inj.sv
rtl/estop/sl_estop_entries.sv
rtl/estop/sl_estop_egress.sv
rtl/estop/sl_estop_lane.sv
rtl/estop/sl_estop_regs.sv
rtl/estop/sl_estop.sv
