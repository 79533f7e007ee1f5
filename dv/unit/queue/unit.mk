# Port crossing and port queue testbench

QUEUE_BUILD ?= $(BUILD)/queue
QUEUE_TB_FILES := dv/unit/queue/tb_queue.f

# Waivers: only the testbench carries a timescale, and the classifier
# interface names a signal abort, which is also a C library name
QUEUE_VWAIVERS := -Wno-TIMESCALEMOD -Wno-SYMRSVDWORD

QUEUE_RX_TB_FILES := dv/unit/queue/tb_rx_queue.f

UNIT_TESTS += test-queue test-rx-queue
VUNIT_TESTS += vtest-queue vtest-rx-queue

.PHONY: test-queue vtest-queue test-rx-queue vtest-rx-queue

# Run the queue testbench in the simulator of record
test-queue:
	@mkdir -p $(QUEUE_BUILD)
	@echo "test-queue: seed $(SEED), log in $(QUEUE_BUILD)/test.log"
	set -o pipefail; $(call sim_run,$(QUEUE_TB_FILES),,tb_queue,$(SEED),$(call sim_plusarg,seed=$(SEED))) \
	  2>&1 | tee $(QUEUE_BUILD)/test.log
	@echo "test-queue: seed $(SEED) from a random start state, log in $(QUEUE_BUILD)/test-random.log"
	set -o pipefail; $(call sim_run,$(QUEUE_TB_FILES),,tb_queue,$(SEED),$(call sim_plusarg,seed=$(SEED)) \
	  $(call sim_random_state,$(SEED),ets_port_queue)) 2>&1 | tee $(QUEUE_BUILD)/test-random.log

# Run the same testbench in Verilator, which also collects coverage
vtest-queue:
	@mkdir -p $(QUEUE_BUILD)/verilator
	verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM $(QUEUE_VWAIVERS) $(VERILATOR_UNIT_COVERAGE) \
	  $(VERILATOR_UNIT_BUILD) -Mdir $(QUEUE_BUILD)/verilator --top-module tb_queue \
	  -f $(QUEUE_TB_FILES) -o tb_queue \
	  > $(QUEUE_BUILD)/verilator-build.log 2>&1 || (cat $(QUEUE_BUILD)/verilator-build.log; exit 1)
	set -o pipefail; $(QUEUE_BUILD)/verilator/tb_queue +verilator+seed+$(SEED) +seed=$(SEED) +verilator+error+limit+100000 \
	  +verilator+coverage+file+$(QUEUE_BUILD)/coverage.dat 2>&1 | tee $(QUEUE_BUILD)/vtest.log
	@# The run goes on past a failed bound assertion, so one in the log fails the target
	@! grep -E "%Error|[Aa]ssertion failed" $(QUEUE_BUILD)/vtest.log

# Run the front end, crossing and queue together in the simulator of record
test-rx-queue:
	@mkdir -p $(QUEUE_BUILD)
	@echo "test-rx-queue: seed $(SEED), log in $(QUEUE_BUILD)/test-rx-queue.log"
	set -o pipefail; $(call sim_run,$(QUEUE_RX_TB_FILES),,tb_rx_queue,$(SEED),) \
	  2>&1 | tee $(QUEUE_BUILD)/test-rx-queue.log

# The same in Verilator, with coverage
vtest-rx-queue:
	@mkdir -p $(QUEUE_BUILD)/verilator-rx-queue
	verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM $(QUEUE_VWAIVERS) $(VERILATOR_UNIT_COVERAGE) \
	  $(VERILATOR_UNIT_BUILD) -Mdir $(QUEUE_BUILD)/verilator-rx-queue --top-module tb_rx_queue \
	  -f $(QUEUE_RX_TB_FILES) -o tb_rx_queue \
	  > $(QUEUE_BUILD)/verilator-rx-queue-build.log 2>&1 || \
	  (cat $(QUEUE_BUILD)/verilator-rx-queue-build.log; exit 1)
	set -o pipefail; $(QUEUE_BUILD)/verilator-rx-queue/tb_rx_queue +verilator+seed+$(SEED) \
	  +verilator+error+limit+100000 \
	  +verilator+coverage+file+$(QUEUE_BUILD)/coverage-rx-queue.dat 2>&1 | \
	  tee $(QUEUE_BUILD)/vtest-rx-queue.log
	@! grep -E "%Error|[Aa]ssertion failed" $(QUEUE_BUILD)/vtest-rx-queue.log
