# OpenROAD-flow-scripts settings for bk_top and its units on ASAP7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# Top of the run: bk_top, or one unit laid out alone at the product size
UNIT ?= bk_top

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell sed -e 's#//.*##' $(REPO_DIR)/rtl/bk_top.f))
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# bk_top is laid out at the test size (4 slots per lane, 16 PEs). Units take their product defaults.
ifeq ($(UNIT),bk_top)
export VERILOG_TOP_PARAMS = SLOTS_PER_LANE 4
endif

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros that the RAM wrappers may pick
MEMORY_MACROS = \
  fakeram7_256x34 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39 fakeram7_128x64 fakeram7_64x256 \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram_256x128 fakeram_256x64 fakeram_32x46 \
  fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MEMORY_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MEMORY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Worst setup and hold slack of each corner, for the layout check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_slack.tcl
