[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30
timeout 400

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang --top ets_record_fifo_formal ets_pkg.sv ets_record_if.sv ets_ram_sp.sv ets_record_fifo.sv ets_record_fifo_formal.sv
prep -top ets_record_fifo_formal

[files]
../../rtl/pkg/ets_pkg.sv
../../rtl/if/ets_record_if.sv
../../rtl/common/ets_ram_sp.sv
../../rtl/merge/ets_record_fifo.sv
ets_record_fifo_formal.sv
