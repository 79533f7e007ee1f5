# Receive front end and parser unit tests

RX_BUILD ?= $(BUILD)/rx
RX_CASES := dv/tests/cases/rx/rx_cases.txt
# The testbench sets the time scale and the RTL carries none, the shared
# package holds parameters of every unit, most of them unused here, and the
# testbench forces the drop counter near its top, which reads as a second driver
RX_VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-TIMESCALEMOD -Wno-UNUSEDPARAM \
	-Wno-MULTIDRIVEN $(VERILATOR_UNIT_COVERAGE) $(VERILATOR_UNIT_BUILD)

UNIT_TESTS += test-rx
VUNIT_TESTS += vtest-rx

.PHONY: test-rx vtest-rx cases-rx

# Simulator of record
test-rx:
	@echo "test-rx: tb_rx on $(RX_CASES), seed $(SEED)"
	cd $(ROOT) && $(call sim_run,dv/unit/rx/tb_rx.f,,tb_rx,$(SEED),$(call sim_plusarg,cases=$(RX_CASES)))

# Verilator build of the same testbench, used for coverage
vtest-rx:
	@echo "vtest-rx: building tb_rx with Verilator"
	@mkdir -p $(RX_BUILD)/verilator
	cd $(ROOT) && verilator $(RX_VERILATOR_FLAGS) $(RX_VERILATOR_EXTRA) -f dv/unit/rx/tb_rx.f \
		--top-module tb_rx -Mdir $(RX_BUILD)/verilator -o vtb_rx
	cd $(ROOT) && $(RX_BUILD)/verilator/vtb_rx +cases=$(RX_CASES) +verilator+seed+$(SEED) \
		+verilator+coverage+file+$(RX_BUILD)/coverage.dat

# Regenerate the frames and expected fields (needs scapy)
cases-rx:
	cd $(ROOT) && $(PYTHON) dv/unit/rx/gen_rx_cases.py $(RX_CASES)
