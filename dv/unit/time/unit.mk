# Time base and port synchronizer testbenches

TIME_BUILD ?= $(BUILD)/time
TIME_MODEL := dv/unit/time/time_model.c
TIME_WAIVERS := dv/unit/time/tb_time.vlt
TIME_BENCHES := timebase port_sync

UNIT_TESTS += test-time
VUNIT_TESTS += vtest-time

.PHONY: test-time vtest-time

# Run both testbenches in the simulator of record
test-time:
	@mkdir -p $(TIME_BUILD)
	@set -o pipefail; for bench in $(TIME_BENCHES); do \
	  echo "test-time: tb_$$bench, seed $(SEED), log in $(TIME_BUILD)/test-$$bench.log"; \
	  $(call sim_run,dv/unit/time/tb_$$bench.f,$(TIME_MODEL),tb_$$bench,$(SEED),$(call sim_plusarg,seed=$(SEED))) \
	    2>&1 | tee $(TIME_BUILD)/test-$$bench.log || exit 1; \
	done

# Run the same testbenches in Verilator, which also collects coverage
vtest-time:
	@mkdir -p $(TIME_BUILD)
	@set -o pipefail; for bench in $(TIME_BENCHES); do \
	  echo "vtest-time: tb_$$bench, seed $(SEED), log in $(TIME_BUILD)/vtest-$$bench.log"; \
	  verilator --binary --timing --assert -Wall $(VERILATOR_UNIT_COVERAGE) \
	    $(VERILATOR_UNIT_BUILD) -Mdir $(TIME_BUILD)/verilator-$$bench --top-module tb_$$bench \
	    $(TIME_WAIVERS) -f dv/unit/time/tb_$$bench.f $(ROOT)/$(TIME_MODEL) -o tb_$$bench \
	    > $(TIME_BUILD)/verilator-$$bench.log 2>&1 || { cat $(TIME_BUILD)/verilator-$$bench.log; exit 1; }; \
	  $(TIME_BUILD)/verilator-$$bench/tb_$$bench +verilator+seed+$(SEED) +seed=$(SEED) \
	    +verilator+coverage+file+$(TIME_BUILD)/coverage-$$bench.dat \
	    2>&1 | tee $(TIME_BUILD)/vtest-$$bench.log || exit 1; \
	done
