rtl/sva/ets_regs_sva.sv
rtl/sva/ets_regs_window_sva.sv
rtl/sva/ets_regs_bind.sv
rtl/sva/ets_regs_window_bind.sv
