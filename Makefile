# Elmshorn-TSN

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
SEED ?= 1
PYTHON ?= /usr/bin/python3

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk

UNIT_TESTS :=
VUNIT_TESTS :=

# Verilator builds of the unit testbenches optimize only the eval code, and
# leave the code that runs once (constructors, initial values) at -O0
VERILATOR_UNIT_BUILD := -j 2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# Unit builds count lines, branches and cover points, as the top-level build
# does. Toggle counters are left out, because no report reads them and on
# wide RAM rows they add much of the generated C++.
VERILATOR_UNIT_COVERAGE := --coverage-line --coverage-user

# Units with a testbench of their own
UNITS := common regs rx time queue phase gate checker stream merge dma stats xtap

include $(foreach unit,$(UNITS),dv/unit/$(unit)/unit.mk)
include dv/tb/tb.mk
include tools/gls.mk
include dv/coverage/coverage.mk
include model/model.mk
include dv/formal/formal.mk
include dv/formal/checkers.mk

.PHONY: test unit-tests vunit-tests

unit-tests: $(UNIT_TESTS)

vunit-tests: $(VUNIT_TESTS)

# Environment self-tests: the reference model, the testbench models and
# the pcapng writer against tshark, and the generated register files
ENV_TESTS := model-test env-test pcap-test check-regs-gen

test: unit-tests vunit-tests $(ENV_TESTS) test-top vtest-top target2

# Lint: Verilator -Wall and slang on each shipped build, behavioural RAMs
# and macro RAMs; waivers with their reasons are in rtl/lint.vlt
LINT_BUILD := $(BUILD)/lint
MACRO_MODELS := $(shell cat rtl/common_macros.f 2>/dev/null)

.PHONY: lint lint-verilator lint-slang lint-format elab tool-versions ci

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@echo "lint: Verilator -Wall, behavioural RAMs"
	verilator --lint-only -Wall rtl/lint.vlt -f rtl/ets_top.f --top-module ets_top
	@echo "lint: Verilator -Wall, macro RAMs"
	verilator --lint-only -Wall -DETS_MACROS rtl/lint.vlt $(MACRO_MODELS) -f rtl/ets_top.f --top-module ets_top

lint-slang:
	@echo "lint: slang, behavioural RAMs"
	slang -q --top ets_top -f rtl/ets_top.f
	@echo "lint: slang, macro RAMs"
	slang -q --top ets_top -DETS_MACROS $(MACRO_MODELS) -f rtl/ets_top.f

# Format: every RTL file as Verible writes it
RTL_SOURCES := $(shell find rtl -name '*.sv' | sort)

lint-format:
	@echo "lint: Verible format check of $(words $(RTL_SOURCES)) RTL files"
	@status=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format --verify "$$file" > /dev/null 2>&1 || { echo "  not formatted: $$file"; status=1; }; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: format failed (verible-verilog-format --inplace FILE)"; exit 1; fi
	@echo "lint: format passed"

# Elaboration for synthesis: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(LINT_BUILD)
	@echo "elab: whole design, macro RAMs"
	$(call elab_run,rtl/ets_top.f,ets_top,$(LINT_BUILD)/elab.log) || { cat $(LINT_BUILD)/elab.log; exit 1; }
	@echo "elab: passed"

tool-versions:
	@verilator --version
	@slang --version
	@$(SIMULATOR) --version
	@$(SYNTHESIS) --version

# Mutants of the units whose share has joined CI, one job per unit
MUTANT_UNITS := common regs rx time queue phase gate checker stream merge dma stats xtap
MUTANT_TARGETS := $(addprefix mutants-,$(MUTANT_UNITS))

.PHONY: mutants $(MUTANT_TARGETS)
mutants: $(MUTANT_TARGETS)

$(MUTANT_TARGETS): mutants-%:
	MUTANT_TIMEOUT=900 scripts/mutants_run.sh $*

# What CI runs: the smoke test first, then everything else with the longest
# jobs started first. Coverage reads the Verilator runs, so it ends the list.
CI_GOALS := vtest-top-ci mutants target2 test-top formal vunit-tests unit-tests $(ENV_TESTS) lint elab coverage

ci: smoke
	$(MAKE) --no-print-directory -O -j$(CI_JOBS) $(CI_GOALS) CI_BACKGROUND_NICE=10

CI_JOBS ?= $(shell nproc)

# The Verilator build and the runs that wait for it are the longest chain of
# make ci. Under make ci every other goal runs at a lower priority, so that it
# fills the cores the chain leaves free rather than slowing it down.
CI_BACKGROUND := $(filter-out vtest-top-ci coverage,$(CI_GOALS))
ifneq ($(CI_BACKGROUND_NICE),)
$(CI_BACKGROUND): SHELL := /usr/bin/nice
$(CI_BACKGROUND): .SHELLFLAGS := -n $(CI_BACKGROUND_NICE) /bin/bash -c
endif
