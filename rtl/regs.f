rtl/pkg/ets_pkg.sv
rtl/if/ets_cfg_if.sv
rtl/if/ets_regwin_if.sv
rtl/regs/ets_regs_skid.sv
rtl/regs/ets_regs.sv
