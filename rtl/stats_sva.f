rtl/sva/ets_stats_sva.sv
rtl/sva/ets_stats_events_sva.sv
rtl/sva/ets_stats_rmw_shadow.sv
rtl/sva/ets_stats_rmw_sva.sv
rtl/sva/ets_stats_bind.sv
rtl/sva/ets_stats_rmw_bind.sv
