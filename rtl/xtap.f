rtl/pkg/ets_pkg.sv
rtl/xtap/ets_xtap_pkg.sv
rtl/if/ets_time_if.sv
rtl/if/ets_regwin_if.sv
rtl/if/ets_xtap_if.sv
rtl/if/ets_xtap_merge_if.sv
rtl/common/ets_ram_1r1w.sv
rtl/xtap/ets_xtap_latency.sv
rtl/xtap/ets_xtap_bounds.sv
rtl/xtap/ets_xtap_value.sv
rtl/xtap/ets_xtap_index.sv
rtl/xtap/ets_xtap_kept.sv
rtl/xtap/ets_xtap_attach.sv
rtl/xtap/ets_xtap_pair.sv
rtl/xtap/ets_xtap_regs.sv
rtl/xtap/ets_xtap.sv
