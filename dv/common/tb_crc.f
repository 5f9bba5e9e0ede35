// =============================================================================
// tb_crc.f: files of the CRC-32 testbench
// =============================================================================

dv/common/tb_timescale.sv
rtl/common/sl_crc_pkg.sv
dv/common/tb_verdict_pkg.sv
dv/common/tb_crc.sv
