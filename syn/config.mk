SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# DESIGN_NAME may name a single unit instead of the whole design.
export DESIGN_NAME ?= els_psramc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = asap7

export SDC_FILE = $(SYN_DIR)/els_psramc.sdc
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.60

# Reset pins are left untimed from the floorplan until the clock tree step
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/els_reset_untimed.tcl
export PRE_CTS_TCL = $(SYN_DIR)/els_reset_timed.tcl

# MACROS
# The read and write buffers of both channels, four register files of 128 x 64
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
ifeq ($(DESIGN_NAME),els_psramc)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/els_macro_place.tcl
# Rows stop 6 um short of each macro's sides, so that its 212 pins have room
# to leave on M4 and M5. The macros stand at the side edges, so the rows lost
# on their outer side are few.
export MACRO_ROWS_HALO_X = 6
endif
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
