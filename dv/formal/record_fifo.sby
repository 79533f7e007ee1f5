[tasks]
bmc
prove
prove_depth4

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
prove_depth4: mode prove
timeout 3000

[engines]
bmc: abc bmc3
prove: abc pdr
prove_depth4: abc pdr

[script]
bmc: read_slang --top ets_record_fifo_formal -G DEPTH_UNITS=8 ets_pkg.sv ets_record_if.sv ets_ram_sp.sv ets_record_fifo.sv ets_record_fifo_formal.sv
prove: read_slang --top ets_record_fifo_formal -G DEPTH_UNITS=8 ets_pkg.sv ets_record_if.sv ets_ram_sp.sv ets_record_fifo.sv ets_record_fifo_formal.sv
prove_depth4: read_slang --top ets_record_fifo_formal -G DEPTH_UNITS=4 ets_pkg.sv ets_record_if.sv ets_ram_sp.sv ets_record_fifo.sv ets_record_fifo_formal.sv
prep -top ets_record_fifo_formal

[files]
../../rtl/pkg/ets_pkg.sv
../../rtl/if/ets_record_if.sv
../../rtl/common/ets_ram_sp.sv
../../rtl/merge/ets_record_fifo.sv
ets_record_fifo_formal.sv
