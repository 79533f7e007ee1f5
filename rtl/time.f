rtl/pkg/ets_pkg.sv
rtl/if/ets_time_if.sv
rtl/if/ets_slave_time_if.sv
rtl/if/ets_cfg_if.sv
rtl/if/ets_merge_port_if.sv
rtl/time/ets_time_add.sv
rtl/time/ets_time_counter.sv
rtl/time/ets_timebase.sv
rtl/time/ets_sync_slave.sv
rtl/time/ets_sync_loop.sv
rtl/time/ets_port_sync.sv
