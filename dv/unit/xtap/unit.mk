# Cross-tap matcher testbench

XTAP_DIR := dv/unit/xtap
XTAP_BUILD ?= $(BUILD)/xtap
XTAP_TB_FILES := $(XTAP_DIR)/tb_xtap.f
XTAP_MODEL := $(XTAP_DIR)/xtap_model.c

UNIT_TESTS += test-xtap
VUNIT_TESTS += vtest-xtap

.PHONY: test-xtap vtest-xtap

# Run the cross-tap testbench in the simulator of record
test-xtap:
	@mkdir -p $(XTAP_BUILD)
	@echo "test-xtap: seed $(SEED), log in $(XTAP_BUILD)/test.log"
	set -o pipefail; cd $(ROOT) && $(call sim_run,$(XTAP_TB_FILES),$(XTAP_MODEL),tb_xtap,$(SEED),$(call sim_random_state,$(SEED),ets_xtap)) \
	  2>&1 | tee $(XTAP_BUILD)/test.log

# Run the same testbench in Verilator, which also collects coverage
vtest-xtap:
	@mkdir -p $(XTAP_BUILD)/verilator
	cd $(ROOT) && verilator --binary --timing --assert -Wall $(VERILATOR_UNIT_COVERAGE) \
	  --x-assign unique --x-initial unique $(VERILATOR_UNIT_BUILD) \
	  -Mdir $(XTAP_BUILD)/verilator --top-module tb_xtap $(XTAP_DIR)/lint.vlt \
	  -f $(XTAP_TB_FILES) $(ROOT)/$(XTAP_MODEL) -o tb_xtap \
	  > $(XTAP_BUILD)/verilator-build.log 2>&1 || (cat $(XTAP_BUILD)/verilator-build.log; exit 1)
	set -o pipefail; $(XTAP_BUILD)/verilator/tb_xtap +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(XTAP_BUILD)/coverage.dat 2>&1 | tee $(XTAP_BUILD)/vtest.log
