-f rtl/time.f
rtl/common/ets_sync_bit.sv
rtl/common/ets_cdc_flush.sv
rtl/common/ets_sync_bus.sv
rtl/sva/ets_sync_bus_sva.sv
rtl/sva/ets_sync_bus_bind.sv
rtl/sva/ets_cdc_flush_sva.sv
rtl/sva/ets_cdc_flush_bind.sv
rtl/sva/ets_timebase_sva.sv
rtl/sva/ets_timebase_bind.sv
rtl/sva/ets_port_sync_sva.sv
rtl/sva/ets_port_sync_bind.sv
dv/unit/time/tb_port_sync.sv
