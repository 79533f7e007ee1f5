-f rtl/common.f
-f rtl/common_macros.f
dv/unit/common/tb_ram_sp_env.sv
dv/unit/common/tb_ram_1r1w_env.sv
dv/unit/common/tb_ram.sv
