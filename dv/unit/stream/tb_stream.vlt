`verilator_config
// The window interface carries byte addresses, and the unit decodes words
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ets_regwin_if.sv"
// The testbench reads whole register words and checks single fields
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/stream/*"
// The testbenches mix 32- and 64-bit integers in their arithmetic
lint_off -rule WIDTHEXPAND -file "*dv/unit/stream/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/stream/*"
// The testbench drivers and monitors update their state at once
lint_off -rule BLKSEQ -file "*dv/unit/stream/*"
