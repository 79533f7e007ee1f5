rtl/sva/ets_stats_sva.sv
rtl/sva/ets_stats_events_sva.sv
rtl/sva/ets_stats_bind.sv
