# Line and branch coverage of the RTL and the test plan's cover points

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DIR := $(ROOT)/dv/coverage
COVERAGE_MERGED := $(COVERAGE_BUILD)/merged.dat
COVERAGE_REPORT := $(COVERAGE_BUILD)/report.txt

# Unit runs that write coverage data, beside every run of vtest-top
COVERAGE_UNIT_DATA = $(GATE_BUILD)/coverage.dat $(GATE_BUILD)/elapsed-coverage.dat $(PHASE_BUILD)/coverage.dat \
	$(QUEUE_BUILD)/coverage.dat $(QUEUE_BUILD)/coverage-rx-queue.dat $(STATS_BUILD)/coverage.dat \
	$(STREAM_BUILD)/coverage.dat $(STREAM_BUILD)/coverage_verdict.dat \
	$(foreach bench,$(TIME_BENCHES),$(TIME_BUILD)/coverage-$(bench).dat) $(XTAP_BUILD)/coverage.dat

.PHONY: coverage coverage-report

coverage: vtest-top vunit-tests
	@$(MAKE) --no-print-directory coverage-report

# Merge and judge the data already there, without running the tests
coverage-report:
	@mkdir -p $(COVERAGE_BUILD)
	@rm -rf $(COVERAGE_BUILD)/annotated $(COVERAGE_MERGED)
	@$(PYTHON) $(COVERAGE_DIR)/coverage_report.py --top-runs "$(TOP_RUNS)" --top-data $(VTOP_COVERAGE_DATA) \
	  --unit-data "$(COVERAGE_UNIT_DATA)" --merged $(COVERAGE_MERGED) --root $(ROOT) \
	  --exclusions $(COVERAGE_DIR)/exclusions.tsv --known-issues $(TB_DIR)/known_issues.txt \
	  --cover-scope tb_top.tb_cover --report $(COVERAGE_REPORT)
