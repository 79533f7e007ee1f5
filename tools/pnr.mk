# Layout of every unit and of the whole design by the stock flow

PNR_BUILD ?= $(BUILD)/pnr
PNR_CORES ?= 2
PNR_TIME_LIMIT ?= 5400
PNR_STAGE ?= finish
PNR_RESUME ?=
PNR_ROUTER_EXE := $(shell command -v $(ROUTER))
PNR_FLOW := make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk

# Units in order of size, so the small ones finish first
PNR_UNITS ?= ets_timebase ets_port_sync ets_rx_frontend ets_phase ets_port_cdc ets_dma \
	ets_port_queue ets_regs ets_merge ets_xtap ets_stream_table ets_gate_engine ets_checker ets_stats

# The whole design at reduced size, synthesized and laid out by make pnr
# in a build folder of its own. It runs on PNR_WHOLE_CORES beside
# PNR_UNIT_JOBS unit layouts of PNR_CORES each, which fills 8 cores. The
# whole and the statistics unit each hold up to about 9 GB, so no more
# than two units run at a time even after the whole has ended.
PNR_REDUCED_BUILD ?= $(BUILD)/reduced
PNR_WHOLE_CORES ?= 4
PNR_WHOLE_TIME_LIMIT ?= 7200
PNR_UNIT_JOBS ?= 2
# The reduced whole is synthesized for the full period, the setting that
# its layout was signed off with
PNR_WHOLE_AIM ?= 1
PNR_REDUCED_MAKE = $(MAKE) --no-print-directory ETS_SIZE=reduced BUILD=$(PNR_REDUCED_BUILD) \
	SYN_BUILD=$(PNR_REDUCED_BUILD)/syn PNR_BUILD=$(PNR_REDUCED_BUILD)/pnr

pnr_results = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base
pnr_entry = $(filter $(1):%,$(ETS_UNITS) $(ETS_WHOLE))
pnr_sdc = $(word 3,$(subst :, ,$(call pnr_entry,$(1))))
pnr_list = $(word 2,$(subst :, ,$(call pnr_entry,$(1))))

# Report entry of a layout: folder, clocks of its constraints, label
pnr_report_entry = $(2)/$(1):$(call ets_clocks,$(call pnr_sdc,$(1)))$(if $(3),:$(3))
PNR_REDUCED_CLOCKS := $(subst $(ets_space),$(ets_comma),$(strip \
	$(call ets_top_clocks,$(ETS_REDUCED_PORT_INDICES))))
PNR_REPORT_ENTRIES = $(foreach u,$(PNR_UNITS),$(call pnr_report_entry,$(u),$(PNR_BUILD))) \
	$(PNR_REDUCED_BUILD)/pnr/ets_top:$(PNR_REDUCED_CLOCKS):ets_top_reduced

.PHONY: pnr pnr-units pnr-summary pnr-whole-reduced

# Run one layout from the synthesized netlist, under nice and a time limit.
# The exit code is kept, so the summary shows a failed or stopped run. The
# layout fails at once when its netlist is missing, comes from a failed
# synthesis, or is older than its RTL or constraints.
pnr-%:
	@echo "== layout of $* to $(PNR_STAGE) (router $(PNR_ROUTER_EXE), $(PNR_CORES) cores, limit $(PNR_TIME_LIMIT) s)"
	@test -n "$(PNR_ROUTER_EXE)" || { echo "layout $*: FAIL (no router $(ROUTER) on PATH)"; exit 1; }
	@test -n "$(call pnr_entry,$*)" || { echo "layout $*: FAIL (not a block of syn/units.mk)"; exit 1; }
	@if [ -z "$(PNR_RESUME)" ]; then rm -rf $(PNR_BUILD)/$*; fi
	@test -f $(SYN_BUILD)/$*/$*.v || { echo "layout $*: FAIL (no netlist, run make synth-$* first)"; exit 1; }
	@test "$$(cat $(SYN_BUILD)/$*/exit.txt 2>/dev/null)" = "exit 0" || \
	  { echo "layout $*: FAIL (synthesis of $* did not end with exit 0, see $(SYN_BUILD)/$*/synth.log)"; exit 1; }
	@newer=$$(find $(call pnr_sdc,$*) $(call pnr_list,$*) $$(sed -e 's://.*$$::' -e 's:#.*$$::' $(call pnr_list,$*) $(ETS_COMMON_LIST)) \
	  -newer $(SYN_BUILD)/$*/$*.v 2>&1 | head -3); \
	test -z "$$newer" || { echo "layout $*: FAIL (netlist older than its sources, run make synth-$* again):"; echo "$$newer"; exit 1; }
	@if [ -z "$(PNR_RESUME)" ]; then \
	  mkdir -p $(call pnr_results,$*); \
	  cp $(SYN_BUILD)/$*/$*.v $(call pnr_results,$*)/1_2_yosys.v; \
	  cp $(call pnr_sdc,$*) $(call pnr_results,$*)/1_2_yosys.sdc; \
	  cp $(SYN_BUILD)/$*/$*.v $(PNR_BUILD)/$*/synth_netlist.v; \
	else \
	  echo "   resuming from the stages already done"; \
	  cat $(PNR_BUILD)/$*/exit.txt >> $(PNR_BUILD)/$*/earlier_runs.txt; \
	  mv $(PNR_BUILD)/$*/flow.log $(PNR_BUILD)/$*/flow_earlier.log; \
	fi
	@start=$$(date +%s); status=0; \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL nice -n 10 timeout $(PNR_TIME_LIMIT) $(PNR_FLOW) ETS_BLOCK=$* ETS_NETLIST=$(PNR_BUILD)/$*/synth_netlist.v \
		WORK_HOME=$(PNR_BUILD)/$* OPENROAD_EXE=$(PNR_ROUTER_EXE) NUM_CORES=$(PNR_CORES) \
		-o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc \
		$(PNR_STAGE) > $(PNR_BUILD)/$*/flow.log 2>&1 || status=$$?; \
	echo "exit $$status seconds $$(( $$(date +%s) - start ))" > $(PNR_BUILD)/$*/exit.txt; \
	echo "   exit $$status after $$(( $$(date +%s) - start )) s, last stage: $$(ls -t $(PNR_BUILD)/$*/logs/asap7/$*/base 2>/dev/null | head -1)"
	@$(PYTHON) syn/pnr/pnr_report.py $(call pnr_report_entry,$*,$(PNR_BUILD))

# Synthesis and layout of the whole design at reduced size
pnr-whole-reduced:
	@echo "== whole design at reduced size in $(PNR_REDUCED_BUILD)"
	@$(PNR_REDUCED_MAKE) SYN_THREADS=$(PNR_WHOLE_CORES) SYN_WHOLE_AIM=$(PNR_WHOLE_AIM) synth-ets_top
	@$(PNR_REDUCED_MAKE) PNR_CORES=$(PNR_WHOLE_CORES) PNR_TIME_LIMIT=$(PNR_WHOLE_TIME_LIMIT) \
	  PNR_STAGE=finish PNR_RESUME= pnr-ets_top

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

# Summary of the layouts present; fails on a missing or failed run and on a miss
pnr-summary:
	@$(PYTHON) syn/pnr/pnr_report.py $(PNR_REPORT_ENTRIES)

# Every unit alone at full size and the whole at reduced size, from the
# unit netlists of make synth. Every layout runs to its end, and the
# summary then judges them all.
pnr:
	@test "$(ETS_SIZE)" = full || { echo "pnr: FAIL (make pnr runs at ETS_SIZE=full, and lays out the reduced whole itself)"; exit 1; }
	@status=0; \
	$(MAKE) --no-print-directory pnr-whole-reduced & whole=$$!; \
	$(MAKE) --no-print-directory -k -j$(PNR_UNIT_JOBS) PNR_STAGE=finish PNR_RESUME= \
	  $(addprefix pnr-,$(PNR_UNITS)) || status=$$?; \
	wait $$whole || status=1; \
	echo "== summary of every layout"; \
	$(PYTHON) syn/pnr/pnr_report.py $(PNR_REPORT_ENTRIES) || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: FAIL"; exit 1; fi; \
	echo "pnr: every layout passes"
