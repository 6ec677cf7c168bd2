# Settings for the stock OpenROAD flow on ASAP7; the netlist comes from synthesis (make synth).
export DESIGN_NAME = els_psramc
export DESIGN_NICKNAME = els_psramc
export PLATFORM = asap7

export SDC_FILE = $(ROOT)/syn/els_psramc.sdc
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
