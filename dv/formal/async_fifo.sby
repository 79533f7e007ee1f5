[tasks]
depth2
depth4
depth8

[options]
multiclock on
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
depth2: read_slang --top ets_async_fifo_formal -G DEPTH=2 ets_sync_bit.sv ets_cdc_flush.sv ets_async_fifo.sv ets_async_fifo_formal.sv
depth4: read_slang --top ets_async_fifo_formal -G DEPTH=4 ets_sync_bit.sv ets_cdc_flush.sv ets_async_fifo.sv ets_async_fifo_formal.sv
depth8: read_slang --top ets_async_fifo_formal -G DEPTH=8 ets_sync_bit.sv ets_cdc_flush.sv ets_async_fifo.sv ets_async_fifo_formal.sv
prep -top ets_async_fifo_formal

[files]
../../rtl/common/ets_sync_bit.sv
../../rtl/common/ets_cdc_flush.sv
../../rtl/common/ets_async_fifo.sv
ets_async_fifo_formal.sv
