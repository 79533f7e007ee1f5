# Merge unit tests

MERGE_DIR := dv/unit/merge
MERGE_BUILD := $(BUILD)/merge
MERGE_VERILATOR := verilator --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME \
	-Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-BLKSEQ -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	--timescale 1ns/1ps $(VERILATOR_UNIT_COVERAGE) $(VERILATOR_UNIT_BUILD)

UNIT_TESTS += test-merge
VUNIT_TESTS += vtest-merge

.PHONY: test-merge vtest-merge

# Run the merge testbench in the simulator of record
test-merge:
	@echo "merge unit test, simulator of record, seed $(SEED)"
	mkdir -p $(MERGE_BUILD)
	cd $(ROOT) && $(call sim_run,$(MERGE_DIR)/tb_merge.f,,tb_merge,$(SEED),--timescale 1ns/1ps $(call sim_random_state,$(SEED),ets_merge))

# Run the same testbench in Verilator
vtest-merge:
	@echo "merge unit test, Verilator, seed $(SEED)"
	mkdir -p $(MERGE_BUILD)/verilator
	cd $(ROOT) && $(MERGE_VERILATOR) -f $(MERGE_DIR)/tb_merge.f --top-module tb_merge \
		-Mdir $(MERGE_BUILD)/verilator -o tb_merge
	$(MERGE_BUILD)/verilator/tb_merge +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(MERGE_BUILD)/coverage.dat
