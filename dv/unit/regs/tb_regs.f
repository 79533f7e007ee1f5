-f rtl/regs.f
-f rtl/regs_sva.f
+incdir+dv/unit/regs
dv/unit/regs/tb_regs_map_pkg.sv
dv/unit/regs/tb_regs_window.sv
dv/unit/regs/tb_regs.sv
