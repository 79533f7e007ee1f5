rtl/pkg/ets_pkg.sv
rtl/if/ets_time_if.sv
rtl/if/ets_rx_wr_if.sv
rtl/if/ets_rx_rd_if.sv
rtl/if/ets_classify_if.sv
rtl/if/ets_merge_port_if.sv
rtl/queue/ets_port_cdc.sv
rtl/queue/ets_port_queue_keys.sv
rtl/queue/ets_port_queue_payload.sv
rtl/queue/ets_port_queue_control.sv
rtl/queue/ets_port_queue_losses.sv
rtl/queue/ets_port_queue.sv
