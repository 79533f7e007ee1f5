# Stream table testbench

STREAM_BUILD ?= $(BUILD)/stream
STREAM_TB_FILES := dv/unit/stream/tb_stream.f
STREAM_MODEL := dv/unit/stream/stream_model.c

UNIT_TESTS += test-stream
VUNIT_TESTS += vtest-stream

.PHONY: test-stream vtest-stream

# Run the stream testbench in the simulator of record, from reset values and
# from a random start state
test-stream:
	@mkdir -p $(STREAM_BUILD)
	@echo "test-stream: seed $(SEED), logs in $(STREAM_BUILD)"
	set -o pipefail; $(call sim_run,$(STREAM_TB_FILES),$(STREAM_MODEL),tb_stream,$(SEED),) \
	  2>&1 | tee $(STREAM_BUILD)/test.log
	set -o pipefail; $(call sim_run,$(STREAM_TB_FILES),$(STREAM_MODEL),tb_stream,$(SEED),$(call sim_random_state,$(SEED),ets_stream_table)) \
	  2>&1 | tee $(STREAM_BUILD)/test_random_state.log

# Run the same testbench in Verilator, which also collects coverage
vtest-stream:
	@mkdir -p $(STREAM_BUILD)/verilator
	verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM --coverage \
	  -CFLAGS -O1 -Mdir $(STREAM_BUILD)/verilator --top-module tb_stream \
	  dv/unit/stream/tb_stream.vlt -f $(STREAM_TB_FILES) $(ROOT)/$(STREAM_MODEL) -o tb_stream \
	  > $(STREAM_BUILD)/verilator-build.log 2>&1 || (cat $(STREAM_BUILD)/verilator-build.log; exit 1)
	set -o pipefail; $(STREAM_BUILD)/verilator/tb_stream +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(STREAM_BUILD)/coverage.dat 2>&1 | tee $(STREAM_BUILD)/vtest.log
