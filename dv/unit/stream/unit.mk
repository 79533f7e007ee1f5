# Stream table and stream verdict testbenches

STREAM_BUILD ?= $(BUILD)/stream
STREAM_TB_FILES := dv/unit/stream/tb_stream.f
STREAM_VERDICT_FILES := dv/unit/stream/tb_stream_verdict.f
STREAM_IDS_FILES := dv/unit/stream/tb_stream_ids.f
STREAM_MODEL := dv/unit/stream/stream_model.c
STREAM_VERILATOR := verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM $(VERILATOR_UNIT_COVERAGE) $(VERILATOR_UNIT_BUILD)

UNIT_TESTS += test-stream
VUNIT_TESTS += vtest-stream

.PHONY: test-stream vtest-stream

# Run both testbenches in the simulator of record, the table from reset
# values and from a random start state
test-stream:
	@mkdir -p $(STREAM_BUILD)
	@echo "test-stream: seed $(SEED), logs in $(STREAM_BUILD)"
	set -o pipefail; $(call sim_run,$(STREAM_TB_FILES),$(STREAM_MODEL),tb_stream,$(SEED),) \
	  2>&1 | tee $(STREAM_BUILD)/test.log
	set -o pipefail; $(call sim_run,$(STREAM_TB_FILES),$(STREAM_MODEL),tb_stream,$(SEED),$(call sim_random_state,$(SEED),ets_stream_table)) \
	  2>&1 | tee $(STREAM_BUILD)/test_random_state.log
	set -o pipefail; $(call sim_run,$(STREAM_VERDICT_FILES),$(STREAM_MODEL),tb_stream_verdict,$(SEED),$(call sim_random_state,$(SEED),ets_checker_stream)) \
	  2>&1 | tee $(STREAM_BUILD)/test_verdict.log
	set -o pipefail; $(call sim_run,$(STREAM_IDS_FILES),$(STREAM_MODEL),tb_stream_ids,$(SEED),) \
	  2>&1 | tee $(STREAM_BUILD)/test_ids.log

# Run the same testbenches in Verilator, which also collects coverage
vtest-stream:
	@mkdir -p $(STREAM_BUILD)/verilator $(STREAM_BUILD)/verilator_verdict $(STREAM_BUILD)/verilator_ids
	$(STREAM_VERILATOR) -Mdir $(STREAM_BUILD)/verilator --top-module tb_stream \
	  dv/unit/stream/tb_stream.vlt -f $(STREAM_TB_FILES) $(ROOT)/$(STREAM_MODEL) -o tb_stream \
	  > $(STREAM_BUILD)/verilator-build.log 2>&1 || (cat $(STREAM_BUILD)/verilator-build.log; exit 1)
	set -o pipefail; $(STREAM_BUILD)/verilator/tb_stream +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(STREAM_BUILD)/coverage.dat 2>&1 | tee $(STREAM_BUILD)/vtest.log
	$(STREAM_VERILATOR) -Mdir $(STREAM_BUILD)/verilator_verdict --top-module tb_stream_verdict \
	  dv/unit/stream/tb_stream.vlt -f $(STREAM_VERDICT_FILES) $(ROOT)/$(STREAM_MODEL) -o tb_stream_verdict \
	  > $(STREAM_BUILD)/verilator-verdict-build.log 2>&1 || (cat $(STREAM_BUILD)/verilator-verdict-build.log; exit 1)
	set -o pipefail; $(STREAM_BUILD)/verilator_verdict/tb_stream_verdict +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(STREAM_BUILD)/coverage_verdict.dat 2>&1 | tee $(STREAM_BUILD)/vtest_verdict.log
	$(STREAM_VERILATOR) -Mdir $(STREAM_BUILD)/verilator_ids --top-module tb_stream_ids \
	  dv/unit/stream/tb_stream.vlt -f $(STREAM_IDS_FILES) -o tb_stream_ids \
	  > $(STREAM_BUILD)/verilator-ids-build.log 2>&1 || (cat $(STREAM_BUILD)/verilator-ids-build.log; exit 1)
	set -o pipefail; $(STREAM_BUILD)/verilator_ids/tb_stream_ids +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(STREAM_BUILD)/coverage_ids.dat 2>&1 | tee $(STREAM_BUILD)/vtest_ids.log
