+incdir+dv/tb/tests
dv/tb/ets_tb_rx_if.sv
dv/tb/ets_tb_axil_if.sv
dv/tb/ets_tb_axi_if.sv
dv/tb/ets_tb_pkg.sv
dv/tb/ets_tb_cover_lanes.sv
dv/tb/ets_tb_cover_port.sv
dv/tb/ets_tb_cover.sv
dv/tb/ets_tb_crossing_fault.sv
dv/tb/tb_top.sv
