rtl/pkg/ets_pkg.sv
rtl/rx/ets_rx_pkg.sv
rtl/if/ets_time_if.sv
rtl/if/ets_slave_time_if.sv
rtl/if/ets_rx_wr_if.sv
rtl/if/ets_rx_rd_if.sv
rtl/if/ets_parse_if.sv
rtl/if/ets_classify_if.sv
rtl/if/ets_merge_port_if.sv
-f rtl/common.f
-f rtl/common_sva.f
rtl/rx/ets_rx_crc_step.sv
rtl/rx/ets_rx_decode.sv
rtl/rx/ets_rx_stamp.sv
rtl/rx/ets_rx_realign.sv
rtl/rx/ets_parser.sv
rtl/rx/ets_rx_capture.sv
rtl/rx/ets_rx_frontend.sv
rtl/queue/ets_port_cdc.sv
rtl/queue/ets_port_queue_keys.sv
rtl/queue/ets_port_queue_payload.sv
rtl/queue/ets_port_queue_control.sv
rtl/queue/ets_port_queue_losses.sv
rtl/queue/ets_port_queue.sv
rtl/sva/ets_rx_frontend_sva.sv
rtl/sva/ets_rx_bind.sv
rtl/sva/ets_port_queue_sva.sv
rtl/sva/ets_port_cdc_sva.sv
rtl/sva/ets_port_queue_bind.sv
rtl/sva/ets_port_cdc_bind.sv
dv/unit/queue/tb_rx_queue.sv
