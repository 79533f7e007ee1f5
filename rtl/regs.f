rtl/pkg/ets_pkg.sv
rtl/if/ets_cfg_if.sv
rtl/if/ets_regwin_if.sv
rtl/regs/ets_regs_map_pkg.sv
rtl/regs/ets_regs_skid.sv
rtl/regs/ets_regs_axil.sv
rtl/regs/ets_regs_file.sv
rtl/regs/ets_regs_window.sv
rtl/regs/ets_regs_irq.sv
rtl/regs/ets_regs.sv
