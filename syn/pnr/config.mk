# PROJECT
DH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
DH_MACROS ?= fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 \
             fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeregfile_128x64 fakeregfile_64x64

export PLATFORM        = asap7
export DESIGN_NAME     = dh_demod
export DESIGN_NICKNAME = dh_demod

# NETLIST AND CONSTRAINTS
# The netlist of the project's own synthesis, whole and flat, at eight channels
export SYNTH_NETLIST_FILES = $(DH_ROOT)/build/syn/netlist.v
export SDC_FILE            = $(DH_ROOT)/syn/pnr/constraints.sdc

# MACROS
# The macro libraries are in ns, so they come after the cell libraries, whose first sets the unit
export ADDITIONAL_LEFS = $(foreach m,$(DH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(DH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Slow for setup, fast for hold; the macros have one model, used at both
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# A fixed die, so that the fixed macro places hold for any netlist of about this size.
# The core is 6,959 sites by 1,391 rows, 45% filled by the present netlist.
export DIE_AREA            = 0 0 379.878 379.878
export CORE_AREA           = 2.052 2.16 377.838 377.73
export MACRO_PLACEMENT_TCL = $(DH_ROOT)/syn/pnr/macro_placement.tcl
export MACRO_PLACE_HALO    = 8 8
export PLACE_DENSITY       = 0.60

# TIMING REPAIR
export HOLD_SLACK_MARGIN = 40
export TNS_END_PERCENT   = 100

# Put the reset's paths back under timing once placement has buffered the reset
export PRE_CTS_TCL = $(DH_ROOT)/syn/pnr/reset_timing.tcl

# Keep vias off the open M4 between register file pins and their supply rails
export POST_MACRO_PLACE_TCL = $(DH_ROOT)/syn/pnr/macro_pin_edges.tcl
