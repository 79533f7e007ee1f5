rtl/pkg/ets_pkg.sv
rtl/if/ets_cfg_if.sv
rtl/if/ets_record_if.sv
