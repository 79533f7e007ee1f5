rtl/pkg/ets_pkg.sv
rtl/if/ets_time_if.sv
rtl/if/ets_cfg_if.sv
rtl/if/ets_merge_port_if.sv
rtl/if/ets_record_if.sv
rtl/if/ets_xtap_merge_if.sv
