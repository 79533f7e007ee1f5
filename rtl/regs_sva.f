rtl/sva/ets_regs_sva.sv
rtl/sva/ets_regs_bind.sv
