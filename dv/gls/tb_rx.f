rtl/pkg/ets_pkg.sv
rtl/rx/ets_rx_pkg.sv
rtl/if/ets_slave_time_if.sv
rtl/if/ets_rx_wr_if.sv
