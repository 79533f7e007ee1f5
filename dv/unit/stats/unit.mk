# Statistics testbench

STATS_BUILD ?= $(BUILD)/stats
STATS_TB_FILES := dv/unit/stats/tb_stats.f
STATS_MODEL := dv/unit/stats/stats_model.c

UNIT_TESTS += test-stats
# The Verilator build of this testbench generates about 210 MB of C++, which
# compiles far longer than CI allows, so vtest-stats runs outside CI (make
# vtest-stats, make coverage-all)

.PHONY: test-stats vtest-stats

# Run the stats testbench in the simulator of record
test-stats:
	@mkdir -p $(STATS_BUILD)
	@echo "test-stats: seed $(SEED), log in $(STATS_BUILD)/test.log"
	set -o pipefail; $(call sim_run,$(STATS_TB_FILES),$(STATS_MODEL),tb_stats,$(SEED),) \
	  2>&1 | tee $(STATS_BUILD)/test.log

# Run the same testbench in Verilator, which also collects coverage. Unused
# package parameters are waived, because most of them belong to other units,
# and so are unused signal bits, because the testbench reads single status
# bits and make lint checks the RTL on its own.
vtest-stats:
	@mkdir -p $(STATS_BUILD)/verilator
	verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL --coverage \
	  $(VERILATOR_UNIT_BUILD) -Mdir $(STATS_BUILD)/verilator --top-module tb_stats \
	  -f $(STATS_TB_FILES) $(ROOT)/$(STATS_MODEL) -o tb_stats \
	  > $(STATS_BUILD)/verilator-build.log 2>&1 || (cat $(STATS_BUILD)/verilator-build.log; exit 1)
	set -o pipefail; $(STATS_BUILD)/verilator/tb_stats +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(STATS_BUILD)/coverage.dat 2>&1 | tee $(STATS_BUILD)/vtest.log
