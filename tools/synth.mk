# Synthesis of each unit and of the whole design

SYN_BUILD ?= $(BUILD)/syn
SYN_THREADS ?= $(shell nproc)
SYN_GOAL ?= balanced
# Nets to this many register data pins are buffered by the estimate (0: left to layout)
SYN_PIN_TREES ?= 0
# Share of each period that synthesis builds for, in the whole design and in a unit
SYN_WHOLE_AIM ?= 0.9
SYN_UNIT_AIM ?= 1
SYN_TOOL := gatesyn

# ASAP7 slow corner (WC) cells at the primary threshold voltage
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR ?= $(ASAP7_PLATFORM)/lib/NLDM
ASAP7_VT ?= R
SYN_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_$(ASAP7_VT)VT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_$(ASAP7_VT)VT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_$(ASAP7_VT)VT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_$(ASAP7_VT)VT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_$(ASAP7_VT)VT_SS_nldm_211120.lib.gz

include syn/units.mk

# Macros that the RAM wrappers use, and the shared wrappers, which are
# read only where a unit's own list lacks them
SYN_MACROS := $(basename $(notdir $(shell cat $(ETS_MACRO_LIST))))
SYN_MACRO_LIBS := $(foreach m,$(SYN_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)
SYN_LIBRARY_FILES := $(shell cat $(ETS_COMMON_LIST))
SYN_UNITS := $(ETS_UNITS)
SYN_WHOLE := $(ETS_WHOLE)

# Macros of the build size (RTL_DEFINES), read with the RTL
SYN_DEFINE_OPTIONS := $(foreach d,$(RTL_DEFINES),-define $(d))

syn_name = $(word 1,$(subst :, ,$(1)))
syn_list = $(word 2,$(subst :, ,$(1)))
syn_sdc = $(word 3,$(subst :, ,$(1)))
SYN_UNIT_NAMES := $(foreach u,$(SYN_UNITS),$(call syn_name,$(u)))
SYN_WHOLE_NAME := $(call syn_name,$(SYN_WHOLE))
syn_aim = $(if $(filter $(SYN_WHOLE_NAME),$(call syn_name,$(1))),$(SYN_WHOLE_AIM),$(SYN_UNIT_AIM))

.PHONY: synth synth-units synth-summary $(foreach u,$(SYN_UNITS) $(SYN_WHOLE),synth-$(call syn_name,$(u)))

# Run one synthesis; the log keeps the exit code, so a failed run shows in
# the summary and the other units still run
# $(call syn_run,ENTRY)
define syn_run
synth-$(call syn_name,$(1)):
	@echo "== synthesis of $(call syn_name,$(1))"
	@rm -rf $(SYN_BUILD)/$(call syn_name,$(1))
	@mkdir -p $(SYN_BUILD)/$(call syn_name,$(1))
	@status=0; \
	SYN_PIN_TREES=$(SYN_PIN_TREES) SYN_AIM=$(call syn_aim,$(1)) $(SYN_TOOL) tools/synth.tcl $(call syn_name,$(1)) $(call syn_list,$(1)) $(call syn_sdc,$(1)) \
		$(SYN_BUILD)/$(call syn_name,$(1)) $(SYN_THREADS) "$(SYN_LIBS)" "$(SYN_MACRO_LIBS)" \
		"$(SYN_LIBRARY_FILES)" $(SYN_GOAL) "$(SYN_DEFINE_OPTIONS)" > $(SYN_BUILD)/$(call syn_name,$(1))/synth.log 2>&1 || status=$$$$?; \
	if grep -q '\[SDC-002\]' $(SYN_BUILD)/$(call syn_name,$(1))/synth.log; then \
	  echo "   constraints: a line of $(call syn_sdc,$(1)) did not run (SDC-002), so the run fails"; \
	  grep '\[SDC-002\]' $(SYN_BUILD)/$(call syn_name,$(1))/synth.log | head -5; \
	  if [ $$$$status -eq 0 ]; then status=3; fi; \
	fi; \
	echo "exit $$$$status" > $(SYN_BUILD)/$(call syn_name,$(1))/exit.txt; \
	grep -E '^(synth:|ERROR|Note: \[FLOW-04[0-2]\])' $(SYN_BUILD)/$(call syn_name,$(1))/synth.log || true; \
	echo "   exit $$$$status"
endef
$(foreach u,$(SYN_UNITS) $(SYN_WHOLE),$(eval $(call syn_run,$(u))))

synth_summary = $(PYTHON) tools/synth_summary.py $(SYN_BUILD) \
	$(foreach u,$(1),$(call syn_name,$(u)):$(call syn_sdc,$(u)):$(call ets_clocks,$(call syn_sdc,$(u))))

# Summary of the runs present, every unit, or every unit and the whole
# design; each fails when a run could not be read or a block misses its clock
synth-summary:
	@$(call synth_summary,$(SYN_UNITS) $(if $(wildcard $(SYN_BUILD)/$(SYN_WHOLE_NAME)/exit.txt),$(SYN_WHOLE)))

synth-units: $(addprefix synth-,$(SYN_UNIT_NAMES))
	@$(call synth_summary,$(SYN_UNITS))

synth: $(addprefix synth-,$(SYN_UNIT_NAMES) $(SYN_WHOLE_NAME))
	@$(call synth_summary,$(SYN_UNITS) $(SYN_WHOLE))
