# Layout configuration for OpenROAD-flow-scripts, one block at a time
#
# ETS_BLOCK names a unit of syn/units.mk or the whole design (ets_top).
# The flow reads the synthesized netlist of that block and the same
# constraints that synthesis used.

ETS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(ETS_ROOT)/syn/units.mk

ETS_BLOCK ?= ets_phase
ets_entry = $(filter $(ETS_BLOCK):%,$(ETS_UNITS) $(ETS_WHOLE))
ifeq ($(strip $(ets_entry)),)
  $(error ETS_BLOCK=$(ETS_BLOCK) is not a block of syn/units.mk)
endif
ets_list = $(ETS_ROOT)/$(word 2,$(subst :, ,$(ets_entry)))
ets_sdc = $(ETS_ROOT)/$(word 3,$(subst :, ,$(ets_entry)))

# Design
export PLATFORM = asap7
export DESIGN_NAME = $(ETS_BLOCK)
export DESIGN_NICKNAME = $(ETS_BLOCK)
ets_sources = $(shell cat $(ets_list))
ets_common = $(filter-out $(ets_sources),$(shell cat $(ETS_ROOT)/$(ETS_COMMON_LIST)))
export VERILOG_FILES = $(addprefix $(ETS_ROOT)/,$(ets_sources) $(ets_common))
export VERILOG_DEFINES = -DETS_MACROS
export SDC_FILE = $(ets_sdc)

# RAM macros behind the wrappers
ETS_MACRO_NAMES := $(basename $(notdir $(shell cat $(ETS_ROOT)/$(ETS_MACRO_LIST))))
export ADDITIONAL_LEFS = $(foreach m,$(ETS_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ETS_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for the build, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
