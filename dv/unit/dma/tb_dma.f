rtl/pkg/ets_pkg.sv
rtl/if/ets_cfg_if.sv
rtl/if/ets_record_if.sv
rtl/common/ets_ram_1r1w.sv
rtl/dma/ets_dma_ring_losses.sv
rtl/dma/ets_dma_ring_commit.sv
rtl/dma/ets_dma_ring_space.sv
rtl/dma/ets_dma_ring.sv
rtl/dma/ets_dma.sv
rtl/sva/ets_dma_sva.sv
rtl/sva/ets_dma_bind.sv
dv/unit/dma/tb_dma.sv
