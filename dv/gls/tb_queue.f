rtl/pkg/ets_pkg.sv
rtl/if/ets_time_if.sv
rtl/if/ets_rx_wr_if.sv
rtl/if/ets_rx_rd_if.sv
rtl/if/ets_classify_if.sv
rtl/if/ets_merge_port_if.sv
rtl/common/ets_reset_sync.sv
