# Gate engine testbench

GATE_BUILD ?= $(BUILD)/gate
GATE_TB_FILES := dv/unit/gate/tb_gate.f
GATE_MODEL := dv/unit/gate/gate_model.c

UNIT_TESTS += test-gate
VUNIT_TESTS += vtest-gate

.PHONY: test-gate vtest-gate

# Run the gate testbench in the simulator of record
test-gate:
	@mkdir -p $(GATE_BUILD)
	@echo "test-gate: seed $(SEED), log in $(GATE_BUILD)/test.log"
	set -o pipefail; $(call sim_run,$(GATE_TB_FILES),$(GATE_MODEL),tb_gate,$(SEED),) \
	  2>&1 | tee $(GATE_BUILD)/test.log

# Run the same testbench in Verilator, which also collects coverage. Unused
# package parameters are waived, because most of them belong to other units.
vtest-gate:
	@mkdir -p $(GATE_BUILD)/verilator
	verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM $(VERILATOR_UNIT_COVERAGE) \
	  $(VERILATOR_UNIT_BUILD) -Mdir $(GATE_BUILD)/verilator --top-module tb_gate \
	  dv/unit/gate/tb_gate.vlt -f $(GATE_TB_FILES) $(ROOT)/$(GATE_MODEL) -o tb_gate \
	  > $(GATE_BUILD)/verilator-build.log 2>&1 || (cat $(GATE_BUILD)/verilator-build.log; exit 1)
	set -o pipefail; $(GATE_BUILD)/verilator/tb_gate +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(GATE_BUILD)/coverage.dat 2>&1 | tee $(GATE_BUILD)/vtest.log

# Elapsed-time converter testbench
ELAPSED_TB_FILES := dv/unit/gate/tb_elapsed.f
ELAPSED_MODEL := dv/unit/gate/elapsed_model.c

UNIT_TESTS += test-elapsed
VUNIT_TESTS += vtest-elapsed

.PHONY: test-elapsed vtest-elapsed

test-elapsed:
	@mkdir -p $(GATE_BUILD)
	@echo "test-elapsed: seed $(SEED), log in $(GATE_BUILD)/elapsed.log"
	set -o pipefail; $(call sim_run,$(ELAPSED_TB_FILES),$(ELAPSED_MODEL),tb_elapsed,$(SEED),) \
	  2>&1 | tee $(GATE_BUILD)/elapsed.log

vtest-elapsed:
	@mkdir -p $(GATE_BUILD)/verilator-elapsed
	verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM $(VERILATOR_UNIT_COVERAGE) \
	  $(VERILATOR_UNIT_BUILD) -Mdir $(GATE_BUILD)/verilator-elapsed --top-module tb_elapsed \
	  -f $(ELAPSED_TB_FILES) $(ROOT)/$(ELAPSED_MODEL) -o tb_elapsed \
	  > $(GATE_BUILD)/verilator-elapsed-build.log 2>&1 || (cat $(GATE_BUILD)/verilator-elapsed-build.log; exit 1)
	set -o pipefail; $(GATE_BUILD)/verilator-elapsed/tb_elapsed +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(GATE_BUILD)/elapsed-coverage.dat 2>&1 | tee $(GATE_BUILD)/velapsed.log
