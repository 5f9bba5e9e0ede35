// =============================================================================
// seq.f: files of the sequence unit
// =============================================================================

rtl/seq/sl_seq_pkg.sv
rtl/seq/sl_seq_judge.sv
rtl/seq/sl_seq_regs.sv
rtl/seq/sl_seq_unit.sv
