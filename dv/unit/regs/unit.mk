# Register block unit test

REGS_BUILD := $(BUILD)/regs
REGS_DIR := dv/unit/regs

# The testbench reads only part of the shared interface and package, and
# its scoreboard uses blocking assignments in clocked processes, so these
# three warnings are waived for the testbench build only
REGS_VFLAGS := --binary $(VERILATOR_UNIT_COVERAGE) --timing --assert -Wall -Wno-BLKSEQ -Wno-UNUSEDPARAM \
  -Wno-UNUSEDSIGNAL --timescale 1ps/1ps $(VERILATOR_UNIT_BUILD)

# Run the test in the simulator of record and keep its log
# $(call regs_sim,NAME,EXTRA_OPTIONS)
define regs_sim
	@echo "test-regs: $(1), seed $(SEED)"
	@cd $(ROOT) && $(call sim_run,$(REGS_DIR)/tb_regs.f,,tb_regs,$(SEED),$(2)) \
	  > $(REGS_BUILD)/$(1).log 2>&1; status=$$?; \
	  grep -E "^case:|passed, .* failed|ERROR|rror" $(REGS_BUILD)/$(1).log | tail -20; \
	  grep -qE "^[0-9]+ passed, 0 failed" $(REGS_BUILD)/$(1).log && test $$status -eq 0
endef

.PHONY: test-regs vtest-regs gen-regs check-regs-gen

# Run the port event testbench at one build size and keep its log
# $(call regs_events_sim,NAME,EXTRA_OPTIONS)
define regs_events_sim
	@echo "test-regs: $(1), seed $(SEED)"
	@cd $(ROOT) && $(call sim_run,$(REGS_DIR)/tb_regs_events.f,,tb_regs_events,$(SEED),$(2)) \
	  > $(REGS_BUILD)/$(1).log 2>&1; status=$$?; \
	  grep -E "^case:|^ports:|passed, .* failed|ERROR|rror" $(REGS_BUILD)/$(1).log | tail -20; \
	  grep -qE "^[0-9]+ passed, 0 failed" $(REGS_BUILD)/$(1).log && test $$status -eq 0
endef

test-regs:
	@mkdir -p $(REGS_BUILD)
	$(call regs_sim,regs,)
	$(call regs_sim,regs_random_state,$(call sim_random_state,$(SEED),ets_regs))
	$(call regs_events_sim,regs_events,)
	$(call regs_events_sim,regs_events_reduced,$(call sim_define,ETS_REDUCED))

vtest-regs:
	@mkdir -p $(REGS_BUILD)
	@echo "vtest-regs: regs, seed $(SEED)"
	@rm -rf $(REGS_BUILD)/v_regs
	@cd $(ROOT) && verilator $(REGS_VFLAGS) --top-module tb_regs -Mdir $(REGS_BUILD)/v_regs \
	  -o tb_regs -f $(REGS_DIR)/tb_regs.f > $(REGS_BUILD)/v_regs.build.log 2>&1 \
	  || { tail -20 $(REGS_BUILD)/v_regs.build.log; exit 1; }
	@cd $(ROOT) && $(REGS_BUILD)/v_regs/tb_regs +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(REGS_BUILD)/coverage.dat \
	  > $(REGS_BUILD)/v_regs.log 2>&1; status=$$?; \
	  grep -E "^case:|passed, .* failed|ERROR|rror" $(REGS_BUILD)/v_regs.log | tail -20; \
	  grep -qE "^[0-9]+ passed, 0 failed" $(REGS_BUILD)/v_regs.log && test $$status -eq 0
	@for size in full reduced; do \
	  echo "vtest-regs: regs_events at $$size size, seed $(SEED)"; \
	  rm -rf $(REGS_BUILD)/v_regs_events_$$size; \
	  define=$$([ $$size = reduced ] && echo -DETS_REDUCED); \
	  (cd $(ROOT) && verilator $(REGS_VFLAGS) $$define --top-module tb_regs_events -Mdir $(REGS_BUILD)/v_regs_events_$$size \
	    -o tb_regs_events -f $(REGS_DIR)/tb_regs_events.f > $(REGS_BUILD)/v_regs_events_$$size.build.log 2>&1) \
	    || { tail -20 $(REGS_BUILD)/v_regs_events_$$size.build.log; exit 1; }; \
	  (cd $(ROOT) && $(REGS_BUILD)/v_regs_events_$$size/tb_regs_events +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(REGS_BUILD)/coverage_events_$$size.dat \
	    > $(REGS_BUILD)/v_regs_events_$$size.log 2>&1); status=$$?; \
	  grep -E "^case:|^ports:|passed, .* failed|ERROR|rror" $(REGS_BUILD)/v_regs_events_$$size.log | tail -20; \
	  grep -qE "^[0-9]+ passed, 0 failed" $(REGS_BUILD)/v_regs_events_$$size.log && test $$status -eq 0 || exit 1; \
	done

# Regenerate the register header, map tables and testbench table
gen-regs:
	cd $(ROOT) && $(PYTHON) sw/gen_regs.py

# Fail when a generated file differs from what the description gives
check-regs-gen:
	@rm -rf $(REGS_BUILD)/gen && mkdir -p $(REGS_BUILD)/gen/sw $(REGS_BUILD)/gen/doc/spec \
	  $(REGS_BUILD)/gen/$(REGS_DIR)
	@cp sw/ets_regs.yaml $(REGS_BUILD)/gen/sw/
	@$(PYTHON) sw/gen_regs.py --root $(REGS_BUILD)/gen
	@diff -q $(REGS_BUILD)/gen/sw/ets_regs.h sw/ets_regs.h
	@diff -q $(REGS_BUILD)/gen/doc/spec/registers.rst doc/spec/registers.rst
	@diff -q $(REGS_BUILD)/gen/$(REGS_DIR)/tb_regs_map_pkg.sv $(REGS_DIR)/tb_regs_map_pkg.sv
	@echo "check-regs-gen: generated files match sw/ets_regs.yaml"

UNIT_TESTS += test-regs
VUNIT_TESTS += vtest-regs
