-f rtl/common.f
-f rtl/stream.f
dv/unit/stream/tb_stream.sv
