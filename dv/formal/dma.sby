[tasks]
bmc
prove
cover
cover_small
cover_limit
prove_small_port
bmc_small
bmc_wrap

[options]
bmc: mode bmc
bmc: depth 30
prove: mode prove
prove_small_port: mode prove
bmc_small: mode bmc
bmc_small: depth 32
bmc_wrap: mode bmc
bmc_wrap: depth 36
cover: mode cover
cover: depth 60
cover_small: mode cover
cover_small: depth 40
cover_limit: mode cover
cover_limit: depth 50
cover: vcd_sim on
cover_small: vcd_sim on
cover_limit: vcd_sim on
timeout 3000

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr
prove_small_port: abc pdr
bmc_small: smtbmc bitwuzla
bmc_wrap: smtbmc bitwuzla
cover: smtbmc bitwuzla
cover_small: smtbmc bitwuzla
cover_limit: smtbmc bitwuzla

[script]
bmc: read_slang --top ets_dma_formal ets_pkg.sv ets_cfg_if.sv ets_record_if.sv ets_ram_1r1w.sv ets_dma_ring_losses.sv ets_dma_ring_commit.sv ets_dma_ring_space.sv ets_dma_ring.sv ets_dma.sv ets_dma_formal.sv
prove: read_slang --top ets_dma_formal ets_pkg.sv ets_cfg_if.sv ets_record_if.sv ets_ram_1r1w.sv ets_dma_ring_losses.sv ets_dma_ring_commit.sv ets_dma_ring_space.sv ets_dma_ring.sv ets_dma.sv ets_dma_formal.sv
cover: read_slang --top ets_dma_formal ets_pkg.sv ets_cfg_if.sv ets_record_if.sv ets_ram_1r1w.sv ets_dma_ring_losses.sv ets_dma_ring_commit.sv ets_dma_ring_space.sv ets_dma_ring.sv ets_dma.sv ets_dma_formal.sv
cover_small: read_slang --top ets_dma_formal -G BLOCK_LOG2=7 -G SIZE_LOG2=8 ets_pkg.sv ets_cfg_if.sv ets_record_if.sv ets_ram_1r1w.sv ets_dma_ring_losses.sv ets_dma_ring_commit.sv ets_dma_ring_space.sv ets_dma_ring.sv ets_dma.sv ets_dma_formal.sv
cover_limit: read_slang --top ets_dma_formal -G BLOCK_LOG2=7 -G SIZE_LOG2=10 -G OUTSTANDING=4 ets_pkg.sv ets_cfg_if.sv ets_record_if.sv ets_ram_1r1w.sv ets_dma_ring_losses.sv ets_dma_ring_commit.sv ets_dma_ring_space.sv ets_dma_ring.sv ets_dma.sv ets_dma_formal.sv
bmc_small: read_slang --top ets_dma_formal -G BLOCK_LOG2=7 -G SIZE_LOG2=8 ets_pkg.sv ets_cfg_if.sv ets_record_if.sv ets_ram_1r1w.sv ets_dma_ring_losses.sv ets_dma_ring_commit.sv ets_dma_ring_space.sv ets_dma_ring.sv ets_dma.sv ets_dma_formal.sv
bmc_wrap: read_slang --top ets_dma_formal -G BLOCK_LOG2=7 -G SIZE_LOG2=8 ets_pkg.sv ets_cfg_if.sv ets_record_if.sv ets_ram_1r1w.sv ets_dma_ring_losses.sv ets_dma_ring_commit.sv ets_dma_ring_space.sv ets_dma_ring.sv ets_dma.sv ets_dma_formal.sv
prove_small_port: read_slang --top ets_dma_formal -G BLOCK_LOG2=7 -G SIZE_LOG2=8 -G PORTS=1 ets_pkg.sv ets_cfg_if.sv ets_record_if.sv ets_ram_1r1w.sv ets_dma_ring_losses.sv ets_dma_ring_commit.sv ets_dma_ring_space.sv ets_dma_ring.sv ets_dma.sv ets_dma_formal.sv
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
