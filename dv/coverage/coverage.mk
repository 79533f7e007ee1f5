# Line and branch coverage of the RTL and the test plan's cover points

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DIR := $(ROOT)/dv/coverage
COVERAGE_MERGED := $(COVERAGE_BUILD)/merged.dat
COVERAGE_REPORT := $(COVERAGE_BUILD)/report.txt

# Every Verilator unit run writes coverage data
COVERAGE_UNIT_DATA = $(GATE_BUILD)/coverage.dat $(GATE_BUILD)/elapsed-coverage.dat $(PHASE_BUILD)/coverage.dat \
	$(QUEUE_BUILD)/coverage.dat $(QUEUE_BUILD)/coverage-rx-queue.dat $(STATS_BUILD)/coverage.dat \
	$(STREAM_BUILD)/coverage.dat $(STREAM_BUILD)/coverage_verdict.dat \
	$(foreach bench,$(TIME_BENCHES),$(TIME_BUILD)/coverage-$(bench).dat) $(XTAP_BUILD)/coverage.dat \
	$(CHECKER_BUILD)/coverage.dat $(DMA_BUILD)/coverage.dat $(MERGE_BUILD)/coverage.dat $(REGS_BUILD)/coverage.dat \
	$(RX_BUILD)/coverage.dat \
	$(foreach run,async_fifo async_fifo_jitter sync_bus sync_bus_jitter ram ram_macros,$(COMMON_BUILD)/coverage-$(run).dat)

# The statistics unit's Verilator testbench runs outside CI (see its
# unit.mk), so CI's coverage leaves out its data
COVERAGE_UNIT_DATA_CI = $(filter-out $(STATS_BUILD)/coverage.dat,$(COVERAGE_UNIT_DATA))

.PHONY: coverage coverage-report coverage-all coverage-all-report

# CI judges the Verilator top-level runs that CI makes, coverage-all every run
COVERAGE_OPTIONS = --top-data $(VTOP_COVERAGE_DATA) --root $(ROOT) \
	--exclusions $(COVERAGE_DIR)/exclusions.tsv --known-issues $(TB_DIR)/known_issues.txt \
	--cover-scope tb_top.tb_cover

coverage: vtest-top-ci vunit-tests
	@$(MAKE) --no-print-directory coverage-report

coverage-all: vtest-top vunit-tests vtest-stats
	@$(MAKE) --no-print-directory coverage-all-report

# Merge and judge the data already there, without running the tests
coverage-report:
	@mkdir -p $(COVERAGE_BUILD)
	@rm -rf $(COVERAGE_BUILD)/annotated $(COVERAGE_MERGED)
	@echo "coverage: $(words $(VTOP_CI_RUNS)) top-level runs of CI and every unit run"
	@$(PYTHON) $(COVERAGE_DIR)/coverage_report.py $(COVERAGE_OPTIONS) --unit-data "$(COVERAGE_UNIT_DATA_CI)" \
	  --top-runs "$(VTOP_CI_RUNS)" \
	  --merged $(COVERAGE_MERGED) --report $(COVERAGE_REPORT)

coverage-all-report:
	@mkdir -p $(COVERAGE_BUILD)/all
	@rm -rf $(COVERAGE_BUILD)/all/annotated $(COVERAGE_BUILD)/all/merged.dat
	@echo "coverage-all: all $(words $(TOP_RUNS)) top-level runs and every unit run"
	@$(PYTHON) $(COVERAGE_DIR)/coverage_report.py $(COVERAGE_OPTIONS) --unit-data "$(COVERAGE_UNIT_DATA)" \
	  --top-runs "$(TOP_RUNS)" \
	  --merged $(COVERAGE_BUILD)/all/merged.dat --report $(COVERAGE_BUILD)/all/report.txt --known-key coverage-all
