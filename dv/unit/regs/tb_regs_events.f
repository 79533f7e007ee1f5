-f rtl/regs.f
dv/unit/regs/tb_regs_events.sv
