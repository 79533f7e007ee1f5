# Size of the build

# ETS_SIZE=reduced builds the whole design with 2 ports, 256 streams and 2
# cross-tap pairs for layout, into a build folder of its own
ETS_SIZE ?= full
ETS_REDUCED_PORT_INDICES := 0 1
ifeq ($(ETS_SIZE),reduced)
  RTL_DEFINES := ETS_REDUCED
  ETS_PORT_INDICES := $(ETS_REDUCED_PORT_INDICES)
  BUILD := $(ROOT)/build/reduced
else ifeq ($(ETS_SIZE),full)
  RTL_DEFINES :=
  ETS_PORT_INDICES := 0 1 2 3 4 5 6 7
else
  $(error ETS_SIZE must be full or reduced, not $(ETS_SIZE))
endif
