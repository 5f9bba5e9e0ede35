+incdir+rtl/common
rtl/common/sl_pkg.sv
rtl/common/sl_ram_1r1w.sv
-f rtl/seq/seq.f
dv/seq/seq_ref_pkg.sv
dv/common/tb_verdict_pkg.sv
dv/seq/tb_seq_unit.sv
