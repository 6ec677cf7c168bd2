# Settings for the stock OpenROAD flow on ASAP7; the netlist comes from synthesis (make synth).
# DESIGN_NAME may name a single unit instead of the whole design.
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME ?= els_psramc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = asap7

export SDC_FILE = $(SYN_DIR)/els_psramc.sdc
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.60

# The register-file macro, for a netlist whose buffers were mapped to it
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
