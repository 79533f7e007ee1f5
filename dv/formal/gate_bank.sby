[tasks]
slots3

[options]
mode prove
timeout 3000

[engines]
abc pdr

[script]
read_slang --top ets_gate_bank_formal -G SLOTS=3 ets_pkg.sv ets_checker_bank.sv gate_bank_formal.sv
prep -top ets_gate_bank_formal

[files]
../../rtl/pkg/ets_pkg.sv
../../rtl/classify/ets_checker_bank.sv
gate_bank_formal.sv
