rtl/sva/ets_async_fifo_sva.sv
rtl/sva/ets_async_fifo_bind.sv
rtl/sva/ets_cdc_flush_sva.sv
rtl/sva/ets_cdc_flush_bind.sv
rtl/sva/ets_sync_bus_sva.sv
rtl/sva/ets_sync_bus_bind.sv
