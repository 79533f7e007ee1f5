# Proof properties as concurrent checkers in the unit testbenches

.PHONY: formal-checkers

# Run the DMA unit test with the ring writer checker bound in
formal-checkers:
	@echo "ring writer checker in the dma unit test, simulator of record, seed $(SEED)"
	cd $(ROOT) && $(call sim_run,$(DMA_DIR)/tb_dma.f,dv/formal/ets_dma_ring_checker.sv dv/formal/ets_dma_ring_bind.sv,tb_dma,$(SEED),--timescale 1ns/1ps)
