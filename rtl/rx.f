rtl/pkg/ets_pkg.sv
rtl/rx/ets_rx_pkg.sv
rtl/if/ets_slave_time_if.sv
rtl/if/ets_rx_wr_if.sv
rtl/if/ets_parse_if.sv
rtl/rx/ets_rx_crc_step.sv
rtl/rx/ets_rx_decode.sv
rtl/rx/ets_rx_stamp.sv
rtl/rx/ets_rx_realign.sv
rtl/rx/ets_parser.sv
rtl/rx/ets_rx_capture.sv
rtl/rx/ets_rx_frontend.sv
