rtl/pkg/ets_pkg.sv
rtl/if/ets_stream_if.sv
rtl/if/ets_regwin_if.sv
rtl/stream/ets_stream_pkg.sv
rtl/stream/ets_stream_hash.sv
rtl/stream/ets_stream_regwin.sv
rtl/stream/ets_stream_command.sv
rtl/stream/ets_stream_table.sv
