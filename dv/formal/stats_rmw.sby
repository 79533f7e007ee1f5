[tasks]
tags
bins

[options]
mode prove
timeout 3000

[engines]
abc pdr

[script]
tags: read_slang --top ets_stats_rmw_formal -G TAGS=3 ets_pkg.sv ets_stats_pkg.sv ets_ram_sp.sv ets_stats_rmw.sv ets_stats_rmw_shadow.sv ets_stats_rmw_formal.sv
bins: read_slang --top ets_stats_rmw_formal -G TAGS=0 -G SATURATE=1 ets_pkg.sv ets_stats_pkg.sv ets_ram_sp.sv ets_stats_rmw.sv ets_stats_rmw_shadow.sv ets_stats_rmw_formal.sv
prep -top ets_stats_rmw_formal

[files]
../../rtl/pkg/ets_pkg.sv
../../rtl/stats/ets_stats_pkg.sv
../../rtl/common/ets_ram_sp.sv
../../rtl/stats/ets_stats_rmw.sv
../../rtl/sva/ets_stats_rmw_shadow.sv
ets_stats_rmw_formal.sv
