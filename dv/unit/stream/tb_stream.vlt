`verilator_config
// The window interface carries byte addresses, and the unit decodes words
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_regwin_if.sv"
// The testbench reads whole register words and checks single fields
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/stream/tb_stream.sv"
