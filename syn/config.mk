# Phobos-L2 layout, units of the two-bank build

export PLATFORM = asap7
export DESIGN_NAME = pb_l2_top
export DESIGN_NICKNAME = pb_l2_small

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Netlist and constraints
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/synth/small/pb_l2_top.v
export SDC_FILE = $(PROJECT_DIR)/syn/pb_l2.sdc

# RAM macros
RAM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2

# The macros have no cell GDS, so their empty views are accepted at the merge.
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, with the macros in both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# make pnr writes the die, the core and the macro placement script from the netlist's macros with
# floorplan.py, into the folder that PNR_PLACEMENT names. The macros stand in columns along the left
# and right core edges and rows along the bottom and top, with their pins towards the middle, so the
# automatic macro placer finds none left to place.
ifeq ($(strip $(PNR_PLACEMENT)),)
$(error PNR_PLACEMENT must name the folder of the generated floorplan)
endif
include $(PNR_PLACEMENT)/floorplan.mk

# The bank's reset input gates its queue readies on the way to the outputs, within the reset's
# and the readies' budgets, so its pin stands beside theirs
ifeq ($(DESIGN_NAME),pb_bank)
BANK_READY_PINS = i_rst_n $(foreach ready,fetch data low,$(foreach core,0 1 2 3,o_$(ready)_ready[$(core)]))
export PLACE_PINS_ARGS += -group_pins {$(BANK_READY_PINS)}
endif

# Pins
# The pins take two layers in each direction, so that a unit sized by its pins needs a shorter edge.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Placement
# Global placement is timing-driven and routability-driven. It reruns timing repair and global
# routing of every instance at several steps, which the units of the two-bank build can afford.
export PLACE_DENSITY = 0.60
export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 1

# Timing repair
# Setup repair aims 30 ps past zero, so that the parasitics of the routes keep setup met, and works
# on every failing endpoint. The bank skips the last gasp pass, to bound its run time on 300,000
# cells.
export SETUP_SLACK_MARGIN = 30
ifeq ($(DESIGN_NAME),pb_bank)
export SKIP_LAST_GASP = 1
endif

# Hold repair aims past zero, so that routing detours keep the fast corner met, and may add more
# buffers after clock tree synthesis than the flow's own repair
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(PROJECT_DIR)/syn/hold_repair.tcl

# Sign-off figures for pnr_report.py
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/signoff.tcl
