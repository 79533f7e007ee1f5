-f rtl/common.f
-f rtl/stream.f
-f rtl/stream_sva.f
dv/unit/stream/tb_stream_ids.sv
