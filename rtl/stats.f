rtl/pkg/ets_pkg.sv
rtl/if/ets_stats_if.sv
rtl/if/ets_regwin_if.sv
rtl/common/ets_ram_sp.sv
rtl/stats/ets_stats_pkg.sv
rtl/stats/ets_stats_queue.sv
rtl/stats/ets_stats_events.sv
rtl/stats/ets_stats_rmw.sv
rtl/stats/ets_stats_window.sv
rtl/stats/ets_stats.sv
