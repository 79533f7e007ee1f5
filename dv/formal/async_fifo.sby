[tasks]
depth2
depth4
depth4p

[options]
multiclock on
timeout 3000
depth2: mode prove
depth4: mode bmc
depth4p: mode prove
depth4: depth 40

[engines]
depth2: abc pdr
depth4: smtbmc bitwuzla
depth4p: abc pdr

[script]
depth2: read_slang --top ets_async_fifo_formal -G DEPTH=2 ets_sync_bit.sv ets_cdc_flush.sv ets_async_fifo.sv ets_async_fifo_formal.sv
depth4: read_slang --top ets_async_fifo_formal -G DEPTH=4 ets_sync_bit.sv ets_cdc_flush.sv ets_async_fifo.sv ets_async_fifo_formal.sv
depth4p: read_slang --top ets_async_fifo_formal -G DEPTH=4 ets_sync_bit.sv ets_cdc_flush.sv ets_async_fifo.sv ets_async_fifo_formal.sv
prep -top ets_async_fifo_formal

[files]
../../rtl/common/ets_sync_bit.sv
../../rtl/common/ets_cdc_flush.sv
../../rtl/common/ets_async_fifo.sv
ets_async_fifo_formal.sv
