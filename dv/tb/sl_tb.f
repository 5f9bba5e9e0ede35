--timescale 1ns/1ps
-f rtl/sl_tsn_switch.f
-f dv/tb/sl_tb_files.f
