-f rtl/stats.f
-f rtl/stats_sva.f
dv/unit/stats/tb_stats.sv
