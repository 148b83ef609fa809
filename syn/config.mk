export DESIGN_NAME = bmcr_top
export PLATFORM = asap7

BMCR_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# the netlist comes from the block's own synthesis, named by the caller
export SYNTH_NETLIST_FILES ?= $(BMCR_NETLIST)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(BMCR_SYN_DIR)/bmcr.sdc

# the resets are buffered from placement on, so their recovery checks apply
export BMCR_TIME_RESETS = 1

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# jitter buffer and coefficient table (2048x39), timestamp store (128x64)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# the ten tall macros take about 34,000 um2 of the core
export DIE_AREA = 0 0 260 260
export CORE_AREA = 5 5 255 255
export PLACE_DENSITY = 0.60
