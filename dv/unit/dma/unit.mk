# DMA unit tests

DMA_DIR := dv/unit/dma
DMA_BUILD := $(BUILD)/dma
DMA_VERILATOR := verilator --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME \
	-Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-BLKSEQ -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	--timescale 1ns/1ps $(VERILATOR_UNIT_COVERAGE) $(VERILATOR_UNIT_BUILD)

UNIT_TESTS += test-dma
VUNIT_TESTS += vtest-dma

.PHONY: test-dma vtest-dma

# Run the dma testbench in the simulator of record
test-dma:
	@echo "dma unit test, simulator of record, seed $(SEED)"
	mkdir -p $(DMA_BUILD)
	cd $(ROOT) && $(call sim_run,$(DMA_DIR)/tb_dma.f,,tb_dma,$(SEED),--timescale 1ns/1ps $(call sim_random_state,$(SEED),ets_dma))

# Run the same testbench in Verilator
vtest-dma:
	@echo "dma unit test, Verilator, seed $(SEED)"
	mkdir -p $(DMA_BUILD)/verilator
	cd $(ROOT) && $(DMA_VERILATOR) -f $(DMA_DIR)/tb_dma.f --top-module tb_dma \
		-Mdir $(DMA_BUILD)/verilator -o tb_dma
	$(DMA_BUILD)/verilator/tb_dma +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(DMA_BUILD)/coverage.dat
