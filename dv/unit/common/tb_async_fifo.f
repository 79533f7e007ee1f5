-f rtl/common.f
-f rtl/common_sva.f
dv/unit/common/tb_async_fifo_env.sv
dv/unit/common/tb_async_fifo.sv
