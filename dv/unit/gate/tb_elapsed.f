rtl/pkg/ets_pkg.sv
rtl/classify/ets_elapsed.sv
dv/unit/gate/tb_elapsed.sv
