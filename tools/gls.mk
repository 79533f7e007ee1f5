# Gate-level simulation of the synthesized ets_top with the cell and macro models

GLS_BUILD ?= $(BUILD)/gls
GLS_NETLIST ?= $(SYN_BUILD)/ets_top/ets_top.v
GLS_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MACROS := $(shell cat $(ETS_MACRO_LIST))
GLS_PACKAGES := $(filter %_pkg.sv,$(shell cat $(TOP_LIST)))
GLS_OPTIONS := -nospecify --timescale 1ns/1ps
GLS_TESTS ?= smoke one_port

.PHONY: gls gls-reset-x gls-top

$(GLS_BUILD)/gls.f: $(GLS_NETLIST) $(TOP_LIST) $(ETS_MACRO_LIST)
	@mkdir -p $(GLS_BUILD)
	@test -f $(GLS_NETLIST) || { echo "gls: FAIL (no netlist $(GLS_NETLIST), run make synth-ets_top)"; exit 1; }
	@printf "%s\n" $(GLS_PACKAGES) $(GLS_CELLS) $(GLS_MACROS) $(GLS_NETLIST) > $@

# Unknown start, every reset held, then every control output known
gls-reset-x: $(GLS_BUILD)/gls.f
	@echo "gls reset_x: netlist $(GLS_NETLIST) from unknown state"
	@cd $(ROOT) && $(SIMULATOR) sim -f $(GLS_BUILD)/gls.f dv/gls/tb_reset_x.sv --top tb_reset_x --seed $(SEED) \
		$(GLS_OPTIONS) > $(GLS_BUILD)/reset_x.log 2>&1; status=$$?; \
	grep "^reset_x:" $(GLS_BUILD)/reset_x.log; \
	if [ $$status -eq 0 ] && grep -q "^reset_x: PASS" $(GLS_BUILD)/reset_x.log; then echo "gls reset_x: PASS"; \
	else echo "gls reset_x: FAIL (exit $$status, log $(GLS_BUILD)/reset_x.log)"; exit 1; fi

# Top-level tests on the netlist, from unknown state as the netlist has no start values
GLS_TOP_RUN = cd $(ROOT) && $(SIMULATOR) sim -f $(GLS_BUILD)/gls.f -f $(TB_LIST) $(MODEL_C) --top tb_top --seed @SEED@ \
	$(GLS_OPTIONS) +TEST=@TEST@ +CASES=$(CASES_DIR) +REGMAP=$(REGMAP) +RING_DUMP=$(GLS_BUILD)/logs/@TEST@_seed@SEED@_ring.hex

gls-top: $(GLS_BUILD)/gls.f $(REGMAP)
	@$(TB_DIR)/run_tests.sh $(GLS_BUILD)/logs "$(GLS_TOP_RUN)" $(addsuffix :$(TB_SEED),$(GLS_TESTS))

gls: gls-reset-x gls-top
