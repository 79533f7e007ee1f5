# Cycle-phase unit testbench

PHASE_BUILD ?= $(BUILD)/phase
PHASE_TB_FILES := dv/unit/phase/tb_phase.f
PHASE_MODEL := dv/unit/phase/phase_model.c

UNIT_TESTS += test-phase
VUNIT_TESTS += vtest-phase

.PHONY: test-phase vtest-phase

# Run the phase testbench in the simulator of record
test-phase:
	@mkdir -p $(PHASE_BUILD)
	@echo "test-phase: seed $(SEED), log in $(PHASE_BUILD)/test.log"
	set -o pipefail; $(call sim_run,$(PHASE_TB_FILES),$(PHASE_MODEL),tb_phase,$(SEED),) \
	  2>&1 | tee $(PHASE_BUILD)/test.log

# Run the same testbench in Verilator, which also collects coverage. Unused
# package parameters are waived, because most of them belong to other units.
vtest-phase:
	@mkdir -p $(PHASE_BUILD)/verilator
	verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM $(VERILATOR_UNIT_COVERAGE) \
	  $(VERILATOR_UNIT_BUILD) -Mdir $(PHASE_BUILD)/verilator --top-module tb_phase \
	  -f $(PHASE_TB_FILES) $(ROOT)/$(PHASE_MODEL) -o tb_phase \
	  > $(PHASE_BUILD)/verilator-build.log 2>&1 || (cat $(PHASE_BUILD)/verilator-build.log; exit 1)
	set -o pipefail; $(PHASE_BUILD)/verilator/tb_phase +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(PHASE_BUILD)/coverage.dat 2>&1 | tee $(PHASE_BUILD)/vtest.log
