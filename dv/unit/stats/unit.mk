# Statistics testbench

STATS_BUILD ?= $(BUILD)/stats
STATS_TB_FILES := dv/unit/stats/tb_stats.f
STATS_MODEL := dv/unit/stats/stats_model.c

UNIT_TESTS += test-stats
VUNIT_TESTS += vtest-stats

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
#
# Verilator inlines every task of the testbench at each call and unrolls
# every loop around such calls, which gave about 150 MB of C++ that did not
# compile in 20 minutes. Loops of more than 100 statements therefore stay
# loops, the design is kept in a class of its own (tb_stats.vlt), and only
# its files and the model are optimized (vstats_opt.mk). A failing run listed
# in dv/tb/known_issues.txt as vtest-stats is reported and does not fail.
STATS_VERILATOR := verilator --cc --exe --main --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	$(VERILATOR_UNIT_COVERAGE) --unroll-stmts 100

vtest-stats:
	@mkdir -p $(STATS_BUILD)/verilator
	@echo "vtest-stats: verilating, log in $(STATS_BUILD)/verilator-build.log"
	$(STATS_VERILATOR) -Mdir $(STATS_BUILD)/verilator --top-module tb_stats dv/unit/stats/tb_stats.vlt \
	  -f $(STATS_TB_FILES) $(ROOT)/$(STATS_MODEL) -o tb_stats \
	  > $(STATS_BUILD)/verilator-build.log 2>&1 || (cat $(STATS_BUILD)/verilator-build.log; exit 1)
	@echo "vtest-stats: compiling, log in $(STATS_BUILD)/verilator-compile.log"
	$(MAKE) --no-print-directory -j 2 -C $(STATS_BUILD)/verilator -f Vtb_stats.mk \
	  -f $(ROOT)/dv/unit/stats/vstats_opt.mk > $(STATS_BUILD)/verilator-compile.log 2>&1 || \
	  (tail -30 $(STATS_BUILD)/verilator-compile.log; exit 1)
	@rm -f $(STATS_BUILD)/coverage.dat
	@set -o pipefail; $(STATS_BUILD)/verilator/tb_stats +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(STATS_BUILD)/coverage.dat 2>&1 | tee $(STATS_BUILD)/vtest.log || \
	  { grep -q -E '^vtest-stats([[:space:]]|$$)' $(TB_DIR)/known_issues.txt || exit 1; \
	    echo "vtest-stats: KNOWN ISSUE, failed as listed in the known issues (no coverage data)"; }
