# Top-level tests and the reference model

ROOT ?= $(abspath .)
BUILD ?= $(ROOT)/build
PYTHON ?= /usr/bin/python3
ifndef sim_run
include $(ROOT)/tools/tools.mk
endif

TB_DIR := $(ROOT)/dv/tb
MODEL_DIR := $(ROOT)/dv/model
CASES_DIR := $(ROOT)/dv/tests/cases
TB_BUILD := $(BUILD)/verif
TB_SEED ?= 1

MODEL_C := $(filter-out %_selftest.c,$(sort $(wildcard $(MODEL_DIR)/ets_model*.c)))
TOP_LIST ?= $(ROOT)/rtl/ets_top.f
SVA_LIST ?= $(ROOT)/rtl/ets_sva.f
TB_LIST := $(TB_DIR)/tb_top.f
ENV_LIST := $(TB_DIR)/tb_env.f
REG_DESC ?= $(ROOT)/sw/ets_regs.yaml
REGMAP := $(TB_BUILD)/regmap.txt

# Testbench lint waivers: the package has constants and record fields the
# testbench does not use, class members are set by the tests from outside the
# class, classes share one package file, and test code mixes int counters with
# packed fields on purpose
TB_VERILATOR_WAIVERS := -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-UNDRIVEN -Wno-DECLFILENAME -Wno-WIDTHEXPAND \
	-Wno-WIDTHTRUNC
TB_VERILATOR := verilator --binary --timing --assert -Wall $(TB_VERILATOR_WAIVERS) --timescale 1ps/1ps \
	--x-assign unique --x-initial unique -CFLAGS -O1
TB_VERILATOR_RUN := +verilator+rand+reset+2

# Tests that run on seeds of their own, as name:seed
SEEDED_TESTS :=
DIRECTED_TESTS := smoke one_port all_ports errors reset_core reset_rx alarm_10g alarm_1g guard_one_byte \
	step_backward cycle_333333 boundary_sweep change_mid_frame ring_full schedule_status write_error \
	step_after_change jumbo_1g target1
include $(sort $(wildcard $(TB_DIR)/tests/*.mk))

REGRESS_SEEDS := 1 2 3 4 5 6 7 8
REGRESS_TESTS := all_ports errors reset_core reset_rx step_backward

.PHONY: model-test env-test venv-test pcap-test traffic smoke test-top vtest-top regress target2 verif-test

# Reference model self-test
$(TB_BUILD)/ets_model_selftest: $(MODEL_DIR)/ets_model.c $(MODEL_DIR)/ets_model_selftest.c $(MODEL_DIR)/ets_model.h
	mkdir -p $(TB_BUILD)
	gcc -O2 -Wall -Wextra -std=c11 -o $@ $(MODEL_DIR)/ets_model.c $(MODEL_DIR)/ets_model_selftest.c

model-test: $(TB_BUILD)/ets_model_selftest
	$(TB_BUILD)/ets_model_selftest

# Environment against its own checkers, no design needed
env-test:
	mkdir -p $(TB_BUILD)
	$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/env \
	  "cd $(ROOT) && $(call sim_run,$(ENV_LIST),$(MODEL_C),tb_env,@SEED@,+CASES=$(CASES_DIR))" tb_env:$(TB_SEED)

$(TB_BUILD)/venv/tb_env: $(wildcard $(TB_DIR)/*.sv) $(MODEL_C) $(ENV_LIST)
	mkdir -p $(TB_BUILD)/venv
	cd $(ROOT) && $(TB_VERILATOR) --top-module tb_env -Mdir $(TB_BUILD)/venv -f $(ENV_LIST) $(MODEL_C) \
	  -o tb_env > $(TB_BUILD)/venv/build.log 2>&1 || (tail -30 $(TB_BUILD)/venv/build.log; exit 1)

venv-test: $(TB_BUILD)/venv/tb_env
	$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/venv \
	  "$(TB_BUILD)/venv/tb_env $(TB_VERILATOR_RUN) +verilator+seed+@SEED@ +CASES=$(CASES_DIR)" tb_env:$(TB_SEED)

# Ring dump to pcapng through tshark, on a synthetic ring
pcap-test:
	$(PYTHON) $(TB_DIR)/ring_pcapng.py selftest $(CASES_DIR)/all_ports.frames $(TB_BUILD)/pcap --snap 128

# Regenerate the traffic files
traffic:
	$(PYTHON) $(CASES_DIR)/gen_traffic.py --out $(CASES_DIR)

# Register map from the register description
$(REGMAP): $(REG_DESC) $(TB_DIR)/regmap.py
	mkdir -p $(TB_BUILD)
	$(PYTHON) $(TB_DIR)/regmap.py $(REG_DESC) $@

$(TB_BUILD)/top.f: $(TOP_LIST) $(SVA_LIST) $(TB_LIST)
	mkdir -p $(TB_BUILD)
	cat $(TOP_LIST) $(SVA_LIST) $(TB_LIST) > $@

TOP_RUN = cd $(ROOT) && $(call sim_run,$(TB_BUILD)/top.f,$(MODEL_C),tb_top,@SEED@,$(call sim_random_state,@SEED@,ets_top) \
	$(foreach d,$(RTL_DEFINES),$(call sim_define,$(d))) \
	+TEST=@TEST@ +CASES=$(CASES_DIR) +REGMAP=$(REGMAP) +RING_DUMP=$(TB_BUILD)/logs/top/@TEST@_seed@SEED@_ring.hex)

smoke: $(TB_BUILD)/top.f $(REGMAP)
	$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/top "$(TOP_RUN)" smoke:$(TB_SEED)
	$(PYTHON) $(TB_DIR)/ring_pcapng.py write $(TB_BUILD)/logs/top/smoke_seed$(TB_SEED)_ring.hex \
	  $(TB_BUILD)/logs/top/smoke.pcapng
	$(PYTHON) $(TB_DIR)/ring_pcapng.py check $(TB_BUILD)/logs/top/smoke.pcapng $(CASES_DIR)/smoke.frames --snap 128

# Every run of test-top and vtest-top is a target of its own (top.NAME.SEED
# and vtop.NAME.SEED), so that make -j runs them side by side.
TOP_RUNS = $(SEEDED_TESTS) $(addsuffix :$(TB_SEED),$(DIRECTED_TESTS))

# Runs that took longest in Verilator, longest first. They start before every
# other run, so that the runs still going at the end of make ci are short
# ones. A run not listed here starts after them, in the order of TOP_RUNS.
LONG_RUNS := drain_phase_sweep:2 drain_phase_sweep:3 drain_phase_sweep:1 drain_phase_sweep:4 \
	schedule_status:1 drain_end_write:1 stats_losses:1 stats_streams:1 random:11 random:12 reset_core:1 \
	drain_core_reset:1 stats_mixed:1 stats_snapshot_rules:1 stream_fill:1 drain_clock_stop:1 \
	sched_change_traffic:1 load_stats:1 sched_17_steps:1
longest_first = $(foreach run,$(LONG_RUNS),$(filter $(run),$(1))) $(filter-out $(LONG_RUNS),$(1))
run_targets = $(foreach run,$(call longest_first,$(TOP_RUNS)),$(1).$(subst :,.,$(run)))

test-top: $(call run_targets,top)

# The runs of the simulator of record yield to the Verilator build and runs,
# which are the longest chain of make ci
TOP_NICE ?= nice -n 10

top.%: $(TB_BUILD)/top.f $(REGMAP)
	@$(TOP_NICE) $(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/top "$(TOP_RUN)" $(subst .,:,$*)

# The design is kept in a class of its own (dv/tb/tb_top.vlt), so that its
# eval code is compiled at -O1 while the testbench stays at -O0
# (dv/tb/vtop_opt.mk). Optimizing the files that hold the tests kept gcc
# busy for over an hour on a loaded machine.
TB_TOP_VERILATOR := verilator --main --exe --timing --assert -Wall $(TB_VERILATOR_WAIVERS) --timescale 1ps/1ps \
	--x-assign unique --x-initial unique --output-split 20000 --output-split-cfuncs 2000
# The compile takes jobs of its own rather than slots of the calling make,
# because under make ci every slot is soon held by a long simulation
VTOP_JOBS = -j$(shell nproc)

# Compile the largest generated files first, so that none of them waits
# behind the runtime library at the end
VTOP_FIRST_FILES := 24

# Files of the testbench module over this size that hold a coroutine and no
# per-edge process carry the test groups (dv/tb/vtop_opt.mk)
VTOP_TEST_FILE_BYTES := 500000
VTOP_TEST_OBJECTS = $$(cd $(TB_BUILD)/vtop && for file in Vtb_top_tb_top__[0-9]*.cpp; do \
	  if [ $$(stat -c %s $$file) -gt $(VTOP_TEST_FILE_BYTES) ] && grep -q VlCoroutine $$file && \
	    ! grep -q _sequent__TOP $$file; then echo $${file%.cpp}.o; fi; done | tr '\n' ' ')

# Line, branch and cover-point counters ride on the one top-level build
VERILATOR_COVERAGE := --coverage-line --coverage-user

# The binary depends on every file of the three lists, the testbench and the
# reference model. Files that the sources include are read from the list of
# inputs that the verilating step writes (sources.d), and each of them gets an
# empty rule too, so that a file removed from the tree rebuilds the binary
# rather than stopping make. A file that a list names but that is missing
# stops the build.
VTOP_LISTED = $(foreach file,$(filter-out -% +%,$(shell cat $(TOP_LIST) $(SVA_LIST) $(TB_LIST))), \
	$(if $(filter /%,$(file)),$(file),$(ROOT)/$(file)))
VTOP_DEPENDS = $(TB_BUILD)/top.f $(VTOP_LISTED) $(wildcard $(TB_DIR)/*.sv $(TB_DIR)/tests/*.svh) $(MODEL_C) \
	$(wildcard $(MODEL_DIR)/*.h) $(TB_DIR)/tb_top.vlt $(TB_DIR)/vtop_opt.mk

-include $(TB_BUILD)/vtop/sources.d

# The macros of the build size (RTL_DEFINES) are given as in the simulator of record.
# RTL warnings are printed but not fatal here, because the lint target checks the RTL.
# The reset input also feeds the reset synchronizer's asynchronous assertion, and the
# clock generators compute absolute edge times, so those two warnings are waived
$(TB_BUILD)/vtop/tb_top: $(VTOP_DEPENDS)
	mkdir -p $(TB_BUILD)/vtop
	@echo "vtest-top: verilating the top-level testbench"
	cd $(ROOT) && $(TB_TOP_VERILATOR) -Wno-fatal -Wno-SYNCASYNCNET -Wno-ZERODLY $(VERILATOR_COVERAGE) \
	  $(foreach d,$(RTL_DEFINES),-D$(d)) --top-module tb_top -Mdir $(TB_BUILD)/vtop $(TB_DIR)/tb_top.vlt \
	  -f $(TB_BUILD)/top.f $(MODEL_C) -o tb_top > $(TB_BUILD)/vtop/build.log 2>&1 || \
	  (tail -30 $(TB_BUILD)/vtop/build.log; exit 1)
	tr ' ' '\n' < $(TB_BUILD)/vtop/Vtb_top__ver.d | grep -v -e '^$$' -e '^:$$' | sed 's|^\([^/]\)|$(ROOT)/\1|' | \
	  grep '^$(ROOT)/' | grep -v '^$(BUILD)/' | sort -u > $(TB_BUILD)/vtop/sources.txt
	{ echo "$@: $$(tr '\n' ' ' < $(TB_BUILD)/vtop/sources.txt)"; sed 's/$$/:/' $(TB_BUILD)/vtop/sources.txt; } \
	  > $(TB_BUILD)/vtop/sources.d
	@echo "vtest-top: compiling, log in $(TB_BUILD)/vtop/compile.log"
	$(MAKE) --no-print-directory $(VTOP_JOBS) -C $(TB_BUILD)/vtop -f Vtb_top.mk -f $(TB_DIR)/vtop_opt.mk \
	  VTOP_TEST_OBJECTS="$(VTOP_TEST_OBJECTS)" \
	  $$(cd $(TB_BUILD)/vtop && ls -S Vtb_top*.cpp | head -n $(VTOP_FIRST_FILES) | sed 's/\.cpp$$/.o/') default \
	  > $(TB_BUILD)/vtop/compile.log 2>&1 || (tail -30 $(TB_BUILD)/vtop/compile.log; exit 1)

# Every run writes its own coverage data, removed first so that a run that
# stops early leaves none behind
VTOP_COVERAGE_DATA := $(TB_BUILD)/coverage
VTOP_RUN = cd $(ROOT) && mkdir -p $(VTOP_COVERAGE_DATA) && rm -f $(VTOP_COVERAGE_DATA)/@TEST@_seed@SEED@.dat && \
	$(TB_BUILD)/vtop/tb_top $(TB_VERILATOR_RUN) +verilator+seed+@SEED@ +TEST=@TEST@ \
	+CASES=$(CASES_DIR) +REGMAP=$(REGMAP) +verilator+coverage+file+$(VTOP_COVERAGE_DATA)/@TEST@_seed@SEED@.dat

vtest-top: $(call run_targets,vtop)

# CI runs every Verilator run but those listed here, to keep within its time.
# Each of them is a long run that adds no line, branch or cover point to the
# other runs of CI, as make coverage-report shows on the data with and
# without them, and each runs in CI in the simulator of record.
# vtest-top-extra runs them.
VTOP_OUTSIDE_CI := schedule_status:1 stats_losses:1 stats_streams:1 stats_mixed:1 stream_fill:1 \
	sched_change_traffic:1 sched_17_steps:1 review_stream_load:1 load_sfd_ring_full:1 stream_churn:1
# The boundary review tests with the longest runs are also kept out, to hold
# CI within its time. Whether they add to the coverage of the other runs has
# not been measured; make coverage counts the runs of CI only.
VTOP_OUTSIDE_CI += review_reset_pop_phase:1 review_reset_pop_phase:2 review_abort_waiting_token:1
# The late key removal test takes about three times its run in the
# simulator of record, which CI keeps. Its share of the coverage was not
# measured.
VTOP_OUTSIDE_CI += late_key_removals:1
VTOP_CI_RUNS = $(filter-out $(VTOP_OUTSIDE_CI),$(call longest_first,$(TOP_RUNS)))

.PHONY: vtest-top-ci vtest-top-extra
vtest-top-ci: $(foreach run,$(VTOP_CI_RUNS),vtop.$(subst :,.,$(run)))

vtest-top-extra: $(foreach run,$(filter $(VTOP_OUTSIDE_CI),$(TOP_RUNS)),vtop.$(subst :,.,$(run)))

vtop.%: $(TB_BUILD)/vtop/tb_top $(REGMAP)
	@$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/vtop "$(VTOP_RUN)" $(subst .,:,$*)

regress: $(TB_BUILD)/top.f $(REGMAP)
	$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/regress "$(TOP_RUN)" \
	  $(foreach test,$(REGRESS_TESTS),$(foreach seed,$(REGRESS_SEEDS),$(test):$(seed)))

# Target 2 runs 200 us of line-rate traffic three ways, each a target of its
# own so that make -j runs them side by side
TARGET2_RUNS := target2-random target2-fixed target2-violate
.PHONY: $(TARGET2_RUNS)

target2: $(TARGET2_RUNS)

target2-random: $(TB_BUILD)/top.f $(REGMAP)
	@$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/target2 "$(TOP_RUN) +MAX_CYCLES=2000000000" target2:$(TB_SEED)

target2-fixed: $(TB_BUILD)/top.f $(REGMAP)
	@$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/target2 "$(TOP_RUN) +MAX_CYCLES=2000000000 +FIXED_DELAY=1" \
	  target2:$$(( $(TB_SEED) + 100 ))

target2-violate: $(TB_BUILD)/top.f $(REGMAP)
	@$(TB_DIR)/run_tests.sh $(TB_BUILD)/logs/target2 "$(TOP_RUN) +MAX_CYCLES=2000000000 +ALL_VIOLATE" \
	  target2:$$(( $(TB_SEED) + 200 ))

# Everything that needs no design
verif-test: model-test env-test venv-test pcap-test
