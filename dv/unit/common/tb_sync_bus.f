-f rtl/common.f
-f rtl/common_sva.f
dv/unit/common/tb_sync_bus_env.sv
dv/unit/common/tb_sync_bus.sv
