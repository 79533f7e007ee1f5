-f rtl/queue.f
-f rtl/common.f
-f rtl/common_sva.f
rtl/sva/ets_port_queue_sva.sv
rtl/sva/ets_port_queue_losses_sva.sv
rtl/sva/ets_port_cdc_sva.sv
rtl/sva/ets_port_queue_bind.sv
rtl/sva/ets_port_cdc_bind.sv
dv/unit/queue/tb_queue.sv
