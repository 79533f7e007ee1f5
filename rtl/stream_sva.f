rtl/sva/ets_stream_table_sva.sv
rtl/sva/ets_stream_table_bind.sv
