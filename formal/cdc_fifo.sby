[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
multiclock on
bmc: depth 33
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl/common rtl/common/sl_sync.sv rtl/common/sl_reset_sync.sv rtl/common/sl_cdc_link.sv rtl/common/sl_cdc_fifo.sv tb_fifo_track.sv fv_cdc_fifo.sv --top fv_cdc_fifo
prep -top fv_cdc_fifo

[files]
rtl/common/sl_assert.svh @ROOT@/rtl/common/sl_assert.svh
rtl/common/sl_sync.sv @ROOT@/rtl/common/sl_sync.sv
rtl/common/sl_reset_sync.sv @ROOT@/rtl/common/sl_reset_sync.sv
rtl/common/sl_cdc_link.sv @ROOT@/rtl/common/sl_cdc_link.sv
rtl/common/sl_cdc_fifo.sv @ROOT@/rtl/common/sl_cdc_fifo.sv
tb_fifo_track.sv @ROOT@/dv/common/tb_fifo_track.sv
fv_cdc_fifo.sv @ROOT@/formal/fv_cdc_fifo.sv
