+incdir+dv/tb
dv/tb/sl_tb_if.sv
dv/tb/sl_tb_pkg.sv
dv/tb/tb_top.sv
