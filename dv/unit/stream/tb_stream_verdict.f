rtl/pkg/ets_pkg.sv
rtl/classify/ets_checker_pkg.sv
rtl/classify/ets_checker_stream.sv
dv/unit/stream/tb_stream_verdict.sv
