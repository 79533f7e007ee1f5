-f rtl/rx.f
rtl/sva/ets_rx_frontend_sva.sv
rtl/sva/ets_rx_bind.sv
dv/unit/rx/tb_rx.sv
