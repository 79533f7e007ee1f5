# Checker unit tests

CHECKER_DIR := dv/unit/checker
CHECKER_BUILD := $(BUILD)/checker
CHECKER_VERILATOR := verilator --binary --timing --assert -Wall --x-assign unique --x-initial unique

UNIT_TESTS += test-checker
VUNIT_TESTS += vtest-checker

.PHONY: test-checker vtest-checker

# Run the checker testbench in the simulator of record
test-checker:
	@echo "checker unit test, simulator of record, seed $(SEED)"
	mkdir -p $(CHECKER_BUILD)
	cd $(ROOT) && $(call sim_run,$(CHECKER_DIR)/tb_checker.f,$(CHECKER_DIR)/checker_model.c,tb_checker,$(SEED),$(call sim_random_state,$(SEED),ets_checker))

# Run the same testbench in Verilator
vtest-checker:
	@echo "checker unit test, Verilator, seed $(SEED)"
	mkdir -p $(CHECKER_BUILD)/verilator
	cd $(ROOT) && $(CHECKER_VERILATOR) $(CHECKER_DIR)/lint.vlt -f $(CHECKER_DIR)/tb_checker.f \
		$(ROOT)/$(CHECKER_DIR)/checker_model.c $(VERILATOR_UNIT_COVERAGE) $(VERILATOR_UNIT_BUILD) --top-module tb_checker \
		-Mdir $(CHECKER_BUILD)/verilator -o tb_checker
	$(CHECKER_BUILD)/verilator/tb_checker +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		+verilator+error+limit+100000 +verilator+coverage+file+$(CHECKER_BUILD)/coverage.dat
