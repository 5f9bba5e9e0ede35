// =============================================================================
// regs.f: files of the register unit
// =============================================================================

rtl/regs/sl_regs.sv
