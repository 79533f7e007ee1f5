# Layout of every unit and of the whole design by the stock flow

PNR_BUILD ?= $(BUILD)/pnr
PNR_CORES ?= 2
PNR_TIME_LIMIT ?= 3600
PNR_STAGE ?= finish
PNR_RESUME ?=
PNR_ROUTER_EXE := $(shell command -v $(ROUTER))
PNR_FLOW := make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk

# Units in order of size, so the small ones finish first
PNR_UNITS ?= ets_timebase ets_port_sync ets_rx_frontend ets_phase ets_port_cdc ets_dma \
	ets_port_queue ets_regs ets_merge ets_xtap ets_stream_table ets_gate_engine ets_checker ets_stats

pnr_results = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base
pnr_sdc = $(word 3,$(subst :, ,$(filter $(1):%,$(ETS_UNITS) $(ETS_WHOLE))))

.PHONY: pnr pnr-summary

# Run one layout from the synthesized netlist, under nice and a time limit.
# The exit code is kept, so the summary shows a failed or stopped run.
pnr-%:
	@echo "== layout of $* to $(PNR_STAGE) (router $(PNR_ROUTER_EXE), $(PNR_CORES) cores, limit $(PNR_TIME_LIMIT) s)"
	@test -n "$(PNR_ROUTER_EXE)" || { echo "layout $*: FAIL (no router $(ROUTER) on PATH)"; exit 1; }
	@test -f $(SYN_BUILD)/$*/$*.v || { echo "layout $*: FAIL (no netlist, run make synth-$* first)"; exit 1; }
	@if [ -z "$(PNR_RESUME)" ]; then \
	  rm -rf $(PNR_BUILD)/$*; \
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
	@$(PYTHON) syn/pnr/pnr_report.py $(PNR_BUILD) $*

# Summary of the layouts present; fails on a missing or failed run and on a miss
pnr-summary:
	@$(PYTHON) syn/pnr/pnr_report.py $(PNR_BUILD) $(PNR_UNITS)

pnr:
	@$(MAKE) --no-print-directory -k -j2 $(addprefix pnr-,$(PNR_UNITS)); \
	$(PYTHON) syn/pnr/pnr_report.py $(PNR_BUILD) $(PNR_UNITS)
