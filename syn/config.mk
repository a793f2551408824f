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

# Units are laid out at the product size but for bk_acq, whose chain is laid out as a segment of
# 64 of its 512 PEs with the head and result file of the full unit, and the whole bk_corr. A run of
# bk_top takes the test size (4 slots per lane, 16 PEs).
ifeq ($(UNIT),bk_top)
export VERILOG_TOP_PARAMS = SLOTS_PER_LANE 4
endif
ifeq ($(UNIT),bk_acq)
export VERILOG_TOP_PARAMS = NUM_PE 64
endif

# The whole correlator (four lanes, bk_code and the blocks that the lanes share) is laid out at the
# test size of 4 slots per lane, beside the product-size lane of bk_corr_lane
ifeq ($(UNIT),bk_corr)
export VERILOG_TOP_PARAMS = CFG bk_pkg::BK_CFG_TEST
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

# Core port delays of a unit laid out alone count from the clock at one of its registers, at each
# corner (constraints.sdc, Clocks of the port delays)
export PORT_CLOCK_REFERENCE = 1

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Pins on two layers each way, because some units have several thousand port bits
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# The register block has 9,420 port bits, so its die is sized by its pins rather than its cells
ifeq ($(UNIT),bk_host_regs)
export CORE_UTILIZATION = 25
endif

# The snapshot inputs of bk_meas reach registers on late leaves of the tree, and hold repair without
# a margin left one of them 1 ps short at WC
ifeq ($(UNIT),bk_meas)
export HOLD_SLACK_MARGIN = 10
endif

# The units with ten or more register-file macros left the router over a thousand violations on M4
# at 40%, so they get more room and wider macro halos
ifneq ($(filter $(UNIT),bk_loop bk_lock),)
export CORE_UTILIZATION = 25
export MACRO_PLACE_HALO = 6 6
endif

ifeq ($(UNIT),bk_code)
export CORE_UTILIZATION = 25
export MACRO_PLACE_HALO = 6 6
endif

# 6 um halos, because 10 um halos left the router far more violations at the macro pin faces
ifeq ($(UNIT),bk_integ)
export CORE_UTILIZATION = 25
export MACRO_PLACE_HALO = 6 6
endif

# Under the port loads, repair of the whole correlator without a setup margin leaves WC setup negative
ifeq ($(UNIT),bk_corr)
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 8 8
export SETUP_SLACK_MARGIN = 30
endif

# M5 is kept off each register-file pin column, so the router reaches the pins from the side
ifneq ($(filter $(UNIT),bk_acqq bk_loop bk_lock),)
export POST_MACRO_PLACE_TCL = $(SYN_DIR)/macro_pin_keepout.tcl
endif

# The lock detector's macros go in columns at the west and east core edges, pins toward the core,
# and the ports keep to the other two edges
ifeq ($(UNIT),bk_lock)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_edges.tcl
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
export MACRO_ROWS_HALO_X = 4
endif

# Worst setup and hold slack of each corner, for the layout check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_slack.tcl
