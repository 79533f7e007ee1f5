# Layout configuration of one block

ETS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(ETS_ROOT)/syn/units.mk

# Pick the block
ETS_BLOCK ?= ets_timebase
ets_entry = $(filter $(ETS_BLOCK):%,$(ETS_UNITS) $(ETS_WHOLE))
ifeq ($(strip $(ets_entry)),)
  $(error ETS_BLOCK=$(ETS_BLOCK) is not a block of syn/units.mk)
endif
ets_sdc = $(ETS_ROOT)/$(word 3,$(subst :, ,$(ets_entry)))

# Design from the synthesized netlist and the constraints synthesis used
export PLATFORM = asap7
export DESIGN_NAME = $(ETS_BLOCK)
export DESIGN_NICKNAME = $(ETS_BLOCK)
ETS_NETLIST ?= $(ETS_ROOT)/build/syn/$(ETS_BLOCK)/$(ETS_BLOCK).v
export SYNTH_NETLIST_FILES = $(ETS_NETLIST)
export VERILOG_FILES = $(ETS_NETLIST)
export SDC_FILE = $(ets_sdc)

# RAM macros behind the wrappers
ETS_MACRO_NAMES := $(basename $(notdir $(shell cat $(ETS_ROOT)/$(ETS_MACRO_LIST))))
export ADDITIONAL_LEFS = $(foreach m,$(ETS_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ETS_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60

# Place pins on every track of blocks with more pins than every second
# track of their die edge holds, to keep their utilization, and on two
# more layers for a block that every track of M4 and M5 cannot hold
ETS_PIN_LIMITED := ets_regs ets_checker
ETS_PIN_CROWDED := ets_checker ets_top

# The reduced whole missed global routing with its pins on M4 and M5 alone,
# by up to 10 tracks in the gcells behind the AXI write data pins, so its
# pins take the two more layers as well.
ifneq ($(filter $(ETS_BLOCK),$(ETS_PIN_LIMITED)),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifneq ($(filter $(ETS_BLOCK),$(ETS_PIN_CROWDED)),)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif

# Repair hold past zero in the register block, whose thousands of
# configuration outputs each take several hold buffers. Repair after global
# routing left it at 0.05 ps, and the final layout was up to 4.1 ps short on
# 91 outputs. The margin applies to repair only, and sign-off still times
# hold against zero.
ifeq ($(ETS_BLOCK),ets_regs)
  export HOLD_SLACK_MARGIN = 20
endif

# The register block's hold repair stopped at its buffer limit after the
# clock tree (10,568 buffers) and after global routing (12,689), and the
# layout missed hold at BC by 46.9 ps on 1,480 configuration outputs. A
# second hold repair after the clock tree may add buffers up to 60 % of
# the instances.
ifeq ($(ETS_BLOCK),ets_regs)
  export ETS_HOLD_BUFFER_PERCENT = 60
  export POST_CTS_TCL = $(ETS_PNR)/hold_buffers.tcl
endif

# The gate engine needs the same margin on its phase query outputs
# (ph.ctl_*), which leave registers of the schedule controller and
# take hold buffers up to the minimum output delay. Repair to zero left 13
# of them up to 7.2 ps short after detailed routing.
ifeq ($(ETS_BLOCK),ets_gate_engine)
  export HOLD_SLACK_MARGIN = 20
endif

# The checker's lookup key outputs leave flops the same way, and detailed
# routing took 3.6 ps from one of them (st.lookup_key) that repair to zero
# had met after global routing.
ifeq ($(ETS_BLOCK),ets_checker)
  export HOLD_SLACK_MARGIN = 20
endif

# The port queue's merge outputs (mrg.*) leave flops through an inverter
# and an output buffer, and after repair to zero the layout missed hold at
# BC by 1.5 ps on one of them (mrg.head_line).
ifeq ($(ETS_BLOCK),ets_port_queue)
  export HOLD_SLACK_MARGIN = 20
endif

# The merge missed hold at BC by 0.2 ps on one endpoint after repair to
# zero.
ifeq ($(ETS_BLOCK),ets_merge)
  export HOLD_SLACK_MARGIN = 20
endif

# The time base missed hold at BC by 0.25 ps on two master time outputs
# (master.now) after repair to zero.
ifeq ($(ETS_BLOCK),ets_timebase)
  export HOLD_SLACK_MARGIN = 20
endif

# Repair hold into the RAM macros 20 ps past zero in every block. Routing
# took about 12 ps from the slack that repair left on such paths in the
# statistics unit, and a margin on the whole unit would pad its registered
# outputs as well, which then miss setup.
export ETS_MACRO_HOLD_MARGIN ?= 20

# Resets fan out unbuffered until placement has been resized, so the reset
# paths are left out of timing in floorplan and global placement and taken
# back in from the resize step on.
ETS_PNR := $(ETS_ROOT)/syn/pnr
export PRE_FLOORPLAN_TCL = $(ETS_PNR)/resets_untimed.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(ETS_PNR)/resets_untimed.tcl
export PRE_GLOBAL_PLACE_TCL = $(ETS_PNR)/resets_untimed.tcl
export POST_FLOORPLAN_TCL = $(ETS_PNR)/resets_timed.tcl
export POST_GLOBAL_PLACE_SKIP_IO_TCL = $(ETS_PNR)/resets_timed.tcl
export POST_GLOBAL_PLACE_TCL = $(ETS_PNR)/resets_timed.tcl

# Register files of 128x64 words: their pins need a channel wider than
# the common halo in front of the pin edge, and an abstract whose M4
# obstruction reaches that edge, as the fakeram7 macros have it. The
# abstract is written into the layout's own folder by
# syn/pnr/cover_pin_edge.py. Write it only when it is missing, because
# every stage reads this file again, and a fresh abstract would make the
# flow redo every stage from the netlist on a resumed run.
ETS_PIN_EDGE_BLOCKS := ets_port_queue ets_xtap ets_gate_engine ets_top
ETS_COVERED_MACROS := fakeregfile_128x64
ifneq ($(filter $(ETS_BLOCK),$(ETS_PIN_EDGE_BLOCKS)),)
  export ETS_PIN_HALO_MACROS = $(ETS_COVERED_MACROS)
  export ETS_PIN_HALO ?= 8
  export PRE_MACRO_PLACE_TCL = $(ETS_PNR)/macro_pin_halo.tcl

  ETS_ABSTRACT_DIR := $(WORK_HOME)/abstracts
  ets_cover := $(foreach m,$(filter $(ETS_COVERED_MACROS),$(ETS_MACRO_NAMES)),\
    $(if $(wildcard $(ETS_ABSTRACT_DIR)/$(m).lef),,\
      $(shell python3 $(ETS_PNR)/cover_pin_edge.py $(FLOW_HOME)/platforms/asap7/lef/$(m).lef M4 \
        $(ETS_ABSTRACT_DIR)/$(m).lef > /dev/null || echo FAIL)))
  ifneq ($(strip $(ets_cover)),)
    $(error the abstract of $(ETS_COVERED_MACROS) with its pin edge covered was not written)
  endif
  export ADDITIONAL_LEFS = $(foreach m,$(ETS_MACRO_NAMES),$(if $(filter $(m),$(ETS_COVERED_MACROS)),\
    $(ETS_ABSTRACT_DIR)/$(m).lef,$(PLATFORM_DIR)/lef/$(m).lef))
endif

# List the worst setup paths of the placed whole by unit
ifeq ($(ETS_BLOCK),ets_top)
  export POST_DETAIL_PLACE_TCL = $(ETS_PNR)/placed_paths.tcl
endif

# Count the port delays from the clock tree once it is built, and set the
# hold margin at the macros
export PRE_CTS_TCL = $(ETS_PNR)/before_clock_tree.tcl

# Sign-off figures after the final report
export POST_FINAL_REPORT_TCL = $(ETS_PNR)/signoff.tcl
