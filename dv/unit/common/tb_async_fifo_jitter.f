dv/unit/common/model/ets_sync_bit.sv
rtl/common/ets_reset_sync.sv
rtl/common/ets_cdc_flush.sv
rtl/common/ets_async_fifo.sv
rtl/common/ets_sync_bus.sv
-f rtl/common_sva.f
dv/unit/common/tb_async_fifo_env.sv
dv/unit/common/tb_async_fifo.sv
