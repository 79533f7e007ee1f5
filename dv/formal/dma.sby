[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 30
prove: mode prove
cover: mode cover
cover: depth 60
timeout 3000

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top ets_dma_formal ets_pkg.sv ets_cfg_if.sv ets_record_if.sv ets_ram_1r1w.sv ets_dma_ring_losses.sv ets_dma_ring_commit.sv ets_dma_ring_space.sv ets_dma_ring.sv ets_dma.sv ets_dma_formal.sv
prep -top ets_dma_formal

[files]
../../rtl/pkg/ets_pkg.sv
../../rtl/if/ets_cfg_if.sv
../../rtl/if/ets_record_if.sv
../../rtl/common/ets_ram_1r1w.sv
../../rtl/dma/ets_dma_ring_losses.sv
../../rtl/dma/ets_dma_ring_commit.sv
../../rtl/dma/ets_dma_ring_space.sv
../../rtl/dma/ets_dma_ring.sv
../../rtl/dma/ets_dma.sv
ets_dma_formal.sv
