// =============================================================================
// estop.f: files of the emergency-stop path
// =============================================================================

rtl/estop/sl_estop.sv
